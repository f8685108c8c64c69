// ============================================================================
// shn_llc_tp_formal_chk.sv : T3 parking and owner ID checks
// ============================================================================

module shn_llc_tp_formal_chk #(
    parameter WORDS    = 16,
    parameter PASS_W   = 2,
    parameter PASS_REQ = 2'd0
) (
    input wire              clk,
    input wire              rst_n,
    input wire              t3_valid,
    input wire [PASS_W-1:0] t3_pass,
    input wire              t3_hit,
    input wire              t3_perr,
    input wire              dep_any,
    input wire              wr_en,
    input wire [ WORDS-1:0] hit_owned,
    input wire [ WORDS-1:0] tp_up_hold_words,
    input wire              tp_up_park_hold,
    input wire              dp_cmd_valid,
    input wire [ WORDS-1:0] dp_cmd_own_mask
);

  wire t3_req = t3_valid && (t3_pass == PASS_REQ);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A request pass that meets an older hold writes nothing and takes no
  // acting hold. No request pass writes an owner ID over a word that is
  // owned already, because a new owner of an owned word is written only by a
  // commit pass after the old owner answered.

  a_dep_no_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_req && dep_any && !t3_perr |->
      !wr_en && !dp_cmd_valid && (tp_up_park_hold || tp_up_hold_words == '0))
  else $error("T3: request pass acted on a line held by another tracker");

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_req && t3_hit && dp_cmd_valid |-> (dp_cmd_own_mask & hit_owned) == '0)
  else $error("T3: request pass wrote an owner ID over an owned word");

endmodule

bind shn_llc_tp shn_llc_tp_formal_chk #(
    .WORDS   (WORDS),
    .PASS_W  (PASS_W),
    .PASS_REQ(PASS_REQ)
) u_tp_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .t3_valid        (u_t3.t3_valid),
    .t3_pass         (u_t3.t3_pass),
    .t3_hit          (u_t3.t3_hit),
    .t3_perr         (u_t3.t3_perr),
    .dep_any         (u_t3.dep_any),
    .wr_en           (u_t3.wr_en),
    .hit_owned       (u_t3.hit_owned),
    .tp_up_hold_words(tp_up_hold_words),
    .tp_up_park_hold (tp_up_park_hold),
    .dp_cmd_valid    (dp_cmd_valid),
    .dp_cmd_own_mask (dp_cmd_own_mask)
);
