// ============================================================================
// shn_llc_owner_formal_chk.sv : owner engine forward and progress checks
// ============================================================================

module shn_llc_owner_formal_chk #(
    parameter WORDS       = 16,
    parameter CLIENT_W    = 5,
    parameter NUM_CLIENTS = 32,
    parameter TRK_W       = 6
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      empty,
    input wire                      pop,
    input wire                      err,
    input wire                      push,
    input wire                      resv_nonzero,
    input wire                      oe_resv,
    input wire                      oe_room,
    input wire [         TRK_W-1:0] h_trk,
    input wire [         WORDS-1:0] h_words,
    input wire [WORDS*CLIENT_W-1:0] h_owner,
    input wire [         WORDS-1:0] h_void,
    input wire                      void_go,
    input wire [         WORDS-1:0] void_mask,
    input wire                      sd_fwd_valid,
    input wire                      sd_fwd_ready,
    input wire [              95:0] sd_fwd_flit,
    input wire                      np_fwdo_valid,
    input wire                      np_fwdo_ready,
    input wire [              95:0] np_fwdo_flit,
    input wire                      oe_sent_valid,
    input wire [         TRK_W-1:0] oe_sent_trk,
    input wire                      oe_left_valid,
    input wire [         WORDS-1:0] oe_left_words,
    input wire                      lb_nw_valid,
    input wire                      lb_nw_gnt,
    input wire                      an_rsp_valid,
    input wire [               3:0] an_rsp_op,
    input wire                      ri_fmode,
    input wire                      np_dati_valid,
    input wire                      di_fwddata,
    input wire                      di_fmode,
    input wire                      pz_valid,
    input wire                      vbw_dat
);

  `include "shn_msg.vh"

  // one more step for the words whose vote names no client
  localparam OWNER_STEPS = (NUM_CLIENTS < 32) ? NUM_CLIENTS + 1 : NUM_CLIENTS;
  localparam STEPS = (OWNER_STEPS < WORDS) ? OWNER_STEPS : WORDS;

  // ---------------------------------------------------------------------------
  // Head job history
  // ---------------------------------------------------------------------------
  logic fwd_out;
  logic fwd_job;
  logic [WORDS-1:0] out_mask;
  logic [CLIENT_W-1:0] out_dst;
  logic [WORDS-1:0] sent_now;
  logic [WORDS-1:0] left_now;
  logic [WORDS-1:0] fwded_q;
  logic [WORDS-1:0] left_q;
  int ready_cycles;

  assign fwd_out  = np_fwdo_valid && np_fwdo_ready;
  assign fwd_job  = fwd_out && (np_fwdo_flit[FWD_OP_LSB+:FWD_OP_W] != FWD_INV);
  assign out_mask = np_fwdo_flit[FWD_WMASK_LSB+:WORDS];
  assign out_dst  = np_fwdo_flit[FWD_DST_LSB+:CLIENT_W];
  assign sent_now = fwd_job ? out_mask : void_go ? void_mask : '0;
  assign left_now = oe_left_valid ? oe_left_words : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwded_q      <= '0;
      left_q       <= '0;
      ready_cycles <= 0;
    end else if (empty || pop) begin
      fwded_q      <= '0;
      left_q       <= '0;
      ready_cycles <= 0;
    end else begin
      fwded_q <= fwded_q | sent_now;
      left_q  <= left_q | left_now;
      if (np_fwdo_ready) ready_cycles <= ready_cycles + 1;
    end
  end

  logic owner_ok;
  always_comb begin
    owner_ok = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (out_mask[w] && (h_owner[w*CLIENT_W+:CLIENT_W] != out_dst)) owner_ok = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Forwards and RvkO
  // ---------------------------------------------------------------------------
  a_fwd_owner :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_job |-> owner_ok)
  else $error("owner engine: forward to a client that does not own its words");

  a_fwd_client :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_job |-> (out_mask & h_void) == '0)
  else $error("owner engine: forward for a word whose vote names no client");

  a_fwd_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_job |-> !empty && (np_fwdo_flit[FWD_TRK_LSB+:TRK_W] == h_trk) && (out_mask != '0))
  else $error("owner engine: forward outside the head job");

  a_fwd_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((sent_now | left_now) & ~h_words) == '0 && (sent_now & left_now) == '0 &&
      ((sent_now | left_now) & (fwded_q | left_q)) == '0)
  else $error("owner engine: word forwarded or left twice");

  a_job_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !err |-> (fwded_q | left_q | sent_now | left_now) == h_words)
  else $error("owner engine: job done with words neither forwarded nor left");

  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (oe_sent_valid == (fwd_job || void_go)) &&
      (!fwd_job || oe_sent_trk == np_fwdo_flit[FWD_TRK_LSB+:TRK_W]) &&
      (!void_go || oe_sent_trk == h_trk))
  else $error("owner engine: forward count does not match the flits sent");

  a_inv_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_fwd_ready |-> fwd_out && (np_fwdo_flit == sd_fwd_flit))
  else $error("owner engine: Inv taken but not sent");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Every step takes one owner and loses at most one ready cycle to an Inv.
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_cycles < 2 * STEPS)
  else $error("owner engine: head job not done within %0d ready cycles", 2 * STEPS);

  // ---------------------------------------------------------------------------
  // Rules assumed by the proof
  // ---------------------------------------------------------------------------
  a_resv_room :
  assert property (@(posedge clk) disable iff (!rst_n) oe_resv |-> oe_room)
  else $error("owner engine: reservation without room");

  a_push_resv :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> resv_nonzero)
  else $error("owner engine: job without a reservation");

  a_lb_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) lb_nw_gnt |-> lb_nw_valid)
  else $error("line buffer granted a write that was not requested");

  a_inv_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!an_rsp_valid || void_go || ri_fmode || an_rsp_op == RSP_INVACK) &&
      (!np_dati_valid || !di_fwddata || di_fmode || (!lb_nw_valid && !pz_valid && !vbw_dat)))
  else $error("owner engine: answer to an Inv not taken as its InvAck");

  a_inv_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_fwd_valid && !sd_fwd_ready |=> sd_fwd_valid && $stable(
      sd_fwd_flit
  ))
  else $error("Inv fan-out: offered Inv changed before it was taken");

endmodule

bind shn_llc_owner shn_llc_owner_formal_chk #(
    .WORDS      (WORDS),
    .CLIENT_W   (CLIENT_W),
    .NUM_CLIENTS(NUM_CLIENTS),
    .TRK_W      (TRK_W)
) u_owner_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .empty        (empty),
    .pop          (pop),
    .err          (h_err),
    .push         (push),
    .resv_nonzero (resv_q != '0),
    .oe_resv      (oe_resv),
    .oe_room      (oe_room),
    .h_trk        (h_trk),
    .h_words      (h_words),
    .h_owner      (h_owner),
    .h_void       (h_void),
    .void_go      (void_go),
    .void_mask    (fwd_mask),
    .sd_fwd_valid (sd_fwd_valid),
    .sd_fwd_ready (sd_fwd_ready),
    .sd_fwd_flit  (sd_fwd_flit),
    .np_fwdo_valid(np_fwdo_valid),
    .np_fwdo_ready(np_fwdo_ready),
    .np_fwdo_flit (np_fwdo_flit),
    .oe_sent_valid(oe_sent_valid),
    .oe_sent_trk  (oe_sent_trk),
    .oe_left_valid(oe_left_valid),
    .oe_left_words(oe_left_words),
    .lb_nw_valid  (lb_nw_valid),
    .lb_nw_gnt    (lb_nw_gnt),
    .an_rsp_valid (an_rsp_valid),
    .an_rsp_op    (an_rsp_op),
    .ri_fmode     (ri_fmode),
    .np_dati_valid(np_dati_valid),
    .di_fwddata   (di_fwddata),
    .di_fmode     (tk_di_fmode),
    .pz_valid     (pz_valid),
    .vbw_dat      (vbw_dat)
);
