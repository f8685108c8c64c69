// ============================================================================
// shn_llc_tp_formal_chk.sv : T3 parking and owner ID checks
// ============================================================================

module shn_llc_tp_formal_chk #(
    parameter NUM_TRACKERS = 48,
    parameter WORDS        = 16,
    parameter LADDR_W      = 36,
    parameter PASS_W       = 2,
    parameter PASS_REQ     = 2'd0,
    parameter NX_W         = 3,
    parameter NX_WAIT      = 3'd4,
    parameter REQ_WB       = 3'd6
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            t3_valid,
    input wire [              PASS_W-1:0] t3_pass,
    input wire                            t3_hit,
    input wire                            t3_perr,
    input wire                            dep_any,
    input wire                            wr_en,
    input wire [               WORDS-1:0] hit_owned,
    input wire [               WORDS-1:0] tp_up_hold_words,
    input wire                            tp_up_park_hold,
    input wire                            dp_cmd_valid,
    input wire [               WORDS-1:0] dp_cmd_own_mask,
    input wire [$clog2(NUM_TRACKERS)-1:0] t3_trk,
    input wire [                     2:0] t3_op,
    input wire [             LADDR_W-1:0] t3_laddr,
    input wire                            tp_up_valid,
    input wire [                NX_W-1:0] tp_up_next,
    input wire [        NUM_TRACKERS-1:0] tk_hold_vec
);

  localparam NT = NUM_TRACKERS;
  localparam TRK_W = $clog2(NUM_TRACKERS);

  wire t3_req = t3_valid && (t3_pass == PASS_REQ);

  // ---------------------------------------------------------------------------
  // ReqWB holds
  // ---------------------------------------------------------------------------
  // A ReqWB pass that clears owned words holds them until its commit pass or
  // the release from its data result, which clears its tk_hold_vec bit.

  logic [NT-1:0] wb_q;
  logic [LADDR_W-1:0] wb_laddr_q[NT];
  logic [WORDS-1:0] wb_words_q[NT];
  logic [WORDS-1:0] wb_cleared;

  wire wb_take = tp_up_valid && t3_req && (t3_op == REQ_WB) && (tp_up_next == NX_WAIT) &&
                 !tp_up_park_hold && (tp_up_hold_words != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q <= '0;
    end else begin
      for (int i = 0; i < NT; i++) begin
        if (t3_valid && t3_trk == TRK_W'(i)) begin
          wb_q[i] <= wb_take;
        end else if (!tk_hold_vec[i]) begin
          wb_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_take) begin
      wb_laddr_q[t3_trk] <= t3_laddr;
      wb_words_q[t3_trk] <= tp_up_hold_words;
    end
  end

  always_comb begin
    wb_cleared = '0;
    for (int i = 0; i < NT; i++) begin
      if (wb_q[i] && tk_hold_vec[i] && (t3_trk != TRK_W'(i)) && (wb_laddr_q[i] == t3_laddr)) begin
        wb_cleared = wb_cleared | wb_words_q[i];
      end
    end
  end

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

  a_wb_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_req && dp_cmd_valid |-> (dp_cmd_own_mask & wb_cleared) == '0)
  else $error("T3: request pass took a word that a ReqWB in flight may restore");

endmodule

bind shn_llc_tp shn_llc_tp_formal_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .WORDS       (WORDS),
    .LADDR_W     (LADDR_W),
    .PASS_W      (PASS_W),
    .PASS_REQ    (PASS_REQ),
    .NX_W        (NX_W),
    .NX_WAIT     (NX_WAIT),
    .REQ_WB      (REQ_WB)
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
    .dp_cmd_own_mask (dp_cmd_own_mask),
    .t3_trk          (u_t3.t3_trk),
    .t3_op           (u_t3.t3_op),
    .t3_laddr        (u_t3.t3_laddr),
    .tp_up_valid     (tp_up_valid),
    .tp_up_next      (tp_up_next),
    .tk_hold_vec     (tk_hold_vec)
);
