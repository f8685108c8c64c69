// ============================================================================
// shn_llc_shr_formal_chk.sv : Inv fan-out and ack count checks
// ============================================================================

module shn_llc_shr_formal_chk #(
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter CLIENT_W     = 5,
    parameter TRK_W        = 6,
    parameter LINE_BYTES   = 64
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       init_done,
    input wire                       sd_job_valid,
    input wire  [         TRK_W-1:0] sd_job_trk,
    input wire  [   NUM_CLIENTS-1:0] sd_job_vec,
    input wire                       sd_room,
    input wire                       sd_fwd_valid,
    input wire                       sd_fwd_ready,
    input wire  [              95:0] sd_fwd_flit,
    input wire                       sd_sent_valid,
    input wire  [         TRK_W-1:0] sd_sent_trk,
    input wire                       sd_done_valid,
    input wire  [         TRK_W-1:0] sd_done_trk,
    input wire                       tp_up_valid,
    input wire  [         TRK_W-1:0] tp_up_trk,
    input wire  [               2:0] tp_up_next,
    input wire                       tp_up_w_inv,
    input wire                       an_rsp_valid,
    input wire  [         TRK_W-1:0] an_rsp_trk,
    input wire  [      CLIENT_W-1:0] an_rsp_client,
    input wire                       an_dat_valid,
    input wire  [         TRK_W-1:0] an_dat_trk,
    input wire  [      CLIENT_W-1:0] an_dat_client,
    input wire  [  NUM_TRACKERS-1:0] fmode,
    input wire  [NUM_TRACKERS*4-1:0] st_all,
    input wire  [  NUM_TRACKERS-1:0] done_vec,
    input wire                       alloc,
    input wire  [         TRK_W-1:0] alloc_idx,
    input wire  [  NUM_TRACKERS-1:0] iss_sel,
    input wire  [  NUM_TRACKERS-1:0] inst_now,
    input wire  [  NUM_TRACKERS-1:0] mnt_vec,
    input wire  [  NUM_TRACKERS-1:0] rsp_take,
    input wire  [  NUM_TRACKERS-1:0] drsp_take,
    input wire  [  NUM_TRACKERS-1:0] mdone_take,
    input wire  [  NUM_TRACKERS-1:0] vdone_gnt,
    input wire  [  NUM_TRACKERS-1:0] vdone_req,
    input wire                       bt_last_sure,
    input wire                       bt_last,
    input wire                       tp_up_w_vdp,
    input wire                       tp_up_vb_valid,
    input wire                       tp_up_vic_act,
    input wire  [  NUM_TRACKERS-1:0] w_b_vec,
    input logic [               6:0] cnt_q         [NUM_TRACKERS],
    input logic [  LINE_BYTES/4-1:0] hold_q        [NUM_TRACKERS],
    input logic                      w_inv_q       [NUM_TRACKERS],
    input logic                      w_dp_q        [NUM_TRACKERS],
    input logic                      w_own_q       [NUM_TRACKERS],
    input logic                      w_fill_q      [NUM_TRACKERS],
    input logic                      w_vdp_q       [NUM_TRACKERS],
    input logic                      vact_q        [NUM_TRACKERS],
    input logic                      hvic_q        [NUM_TRACKERS],
    input logic                      vb_valid_q    [NUM_TRACKERS]
);

  `include "shn_msg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Inv model per tracker
  // ---------------------------------------------------------------------------
  // due holds the clients of a tracker's Inv job not yet sent, and out the
  // clients sent an Inv that has no ack yet. An answer to a tracker that
  // waits for no forward is its InvAck, whether it is an RSP or the last
  // flit of a FwdData.

  logic [NUM_CLIENTS-1:0] due_q[NT];
  logic [NUM_CLIENTS-1:0] out_q[NT];
  logic inv_out;
  logic [CLIENT_W-1:0] inv_dst;
  logic [TRK_W-1:0] inv_trk;
  logic ack;
  logic ack_dat;

  assign inv_out = sd_fwd_valid && sd_fwd_ready;
  assign inv_dst = sd_fwd_flit[FWD_DST_LSB+:CLIENT_W];
  assign inv_trk = sd_fwd_flit[FWD_TRK_LSB+:TRK_W];
  assign ack     = an_rsp_valid && !fmode[an_rsp_trk];
  assign ack_dat = an_dat_valid && !fmode[an_dat_trk];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        due_q[t] <= '0;
        out_q[t] <= '0;
      end
    end else begin
      if (inv_out) begin
        due_q[inv_trk][inv_dst] <= 1'b0;
        out_q[inv_trk][inv_dst] <= 1'b1;
      end
      if (ack) begin
        out_q[an_rsp_trk][an_rsp_client] <= 1'b0;
      end
      if (ack_dat) begin
        out_q[an_dat_trk][an_dat_client] <= 1'b0;
      end
      if (sd_job_valid) begin
        due_q[sd_job_trk] <= sd_job_vec;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inv fan-out
  // ---------------------------------------------------------------------------
  a_inv_once :
  assert property (@(posedge clk) disable iff (!rst_n) inv_out |-> due_q[inv_trk][inv_dst])
  else $error("Inv fan-out: Inv to client %0d not due for tracker %0d", inv_dst, inv_trk);

  a_inv_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sd_sent_valid == inv_out) && (!inv_out || sd_sent_trk == inv_trk) &&
      (!inv_out || sd_fwd_flit[FWD_OP_LSB+:FWD_OP_W] == FWD_INV))
  else $error("Inv fan-out: sent count does not match the Inv flits");

  a_inv_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_done_valid |-> (due_q[sd_done_trk] & ~((inv_out && inv_trk == sd_done_trk) ?
                         (NUM_CLIENTS'(1) << inv_dst) : '0)) == '0)
  else $error("Inv fan-out: tracker %0d done with Inv not sent", sd_done_trk);

  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_job_valid |-> due_q[sd_job_trk] == '0 && out_q[sd_job_trk] == '0)
  else $error("Inv fan-out: second job for tracker %0d", sd_job_trk);

  // ---------------------------------------------------------------------------
  // Inv-ack count
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NT; e++) begin : g_entry
      a_ack_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          done_vec[e] |-> due_q[e] == '0 && out_q[e] == '0)
      else $error("tracker %0d completed with an Inv unanswered", e);
    end
  endgenerate

  a_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> out_q[an_rsp_trk][an_rsp_client])
  else $error("InvAck from client %0d for tracker %0d without its Inv", an_rsp_client, an_rsp_trk);

  a_ack_dat_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_dat |-> out_q[an_dat_trk][an_dat_client] &&
                  !(ack && an_rsp_trk == an_dat_trk && an_rsp_client == an_dat_client))
  else $error("FwdData from client %0d for tracker %0d without its Inv", an_dat_client, an_dat_trk);

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // A free entry holds no wait, count, hold or victim. Waits and answers
  // are outstanding only in WAIT, and an entry with none left leaves WAIT in
  // the next cycle.
  logic [NT-1:0] ready_q;
  logic [NT-1:0] ready;
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      ready[t] = (st_all[t*4+:4] == TS_WAIT) && (cnt_q[t] == '0) && !w_inv_q[t] && !w_dp_q[t] &&
                 !w_own_q[t] && !vact_q[t] && !w_b_vec[t] && !w_fill_q[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready;
    end
  end

  generate
    for (e = 0; e < NT; e++) begin : g_state
      logic waiting;
      assign waiting = w_inv_q[e] || w_dp_q[e] || w_own_q[e] || w_fill_q[e] || w_vdp_q[e] ||
                       vact_q[e] || (cnt_q[e] != '0);

      a_free_clean :
      assert property (@(posedge clk) disable iff (!rst_n)
          st_all[e*4+:4] == TS_FREE |-> !waiting && !hvic_q[e] && !vb_valid_q[e] && hold_q[e] == '0)
      else $error("free tracker %0d holds state", e);

      a_wait_only :
      assert property (@(posedge clk) disable iff (!rst_n) waiting |-> st_all[e*4+:4] == TS_WAIT)
      else $error("tracker %0d waits outside WAIT", e);

      a_cnt_max :
      assert property (@(posedge clk) disable iff (!rst_n) int'(cnt_q[e]) <= LINE_BYTES / 4 + NUM_CLIENTS)
      else $error("tracker %0d counts more answers than words and clients", e);

      a_wait_exit :
      assert property (@(posedge clk) disable iff (!rst_n) ready_q[e] |-> st_all[e*4+:4] != TS_WAIT)
      else $error("tracker %0d stayed in WAIT with nothing left", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Rules assumed by the proof
  // ---------------------------------------------------------------------------
  logic [TS_W-1:0] st[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) st[t] = st_all[t*TS_W+:TS_W];
  end

  a_job_with_update :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
      (sd_job_valid == (tp_up_valid && tp_up_next == NX_WAIT && tp_up_w_inv)) &&
      (!sd_job_valid || (sd_job_trk == tp_up_trk && sd_room)))
  else $error("Inv job without its T3 update");

  a_update_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) tp_up_valid |-> st[tp_up_trk] == TS_PIPE)
  else $error("T3 update for tracker %0d outside its pass", tp_up_trk);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> st[alloc_idx] == TS_FREE)
  else $error("allocation of busy tracker %0d", alloc_idx);

  a_vic_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_up_valid && (tp_up_w_vdp || tp_up_vb_valid) |-> tp_up_vic_act)
  else $error("T3 update waits on a victim without one");

  a_last_sure :
  assert property (@(posedge clk) disable iff (!rst_n) bt_last_sure |-> bt_last)
  else $error("last fill beat announced on a beat that is not last");

  generate
    for (e = 0; e < NT; e++) begin : g_rule
      a_iss_candidate :
      assert property (@(posedge clk) disable iff (!rst_n)
          iss_sel[e] |-> inst_now[e] || st[e] == TS_NEW || st[e] == TS_PARK || st[e] == TS_COMMIT)
      else $error("tracker %0d issued outside a candidate state", e);

      a_take_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!rsp_take[e] || ((st[e] == TS_PULL || st[e] == TS_RSP) && !mnt_vec[e])) &&
          (!drsp_take[e] || st[e] == TS_DRSP) &&
          (!mdone_take[e] || (st[e] == TS_RSP && mnt_vec[e])) && (!vdone_gnt[e] || vdone_req[e]))
      else $error("response handshake for tracker %0d outside its state", e);
    end
  endgenerate

endmodule

bind shn_llc_slice shn_llc_shr_formal_chk #(
    .NUM_CLIENTS (NUM_CLIENTS),
    .NUM_TRACKERS(NUM_TRACKERS),
    .CLIENT_W    (CLIENT_W),
    .TRK_W       (TRK_W),
    .LINE_BYTES  (LINE_BYTES)
) u_shr_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .sd_job_valid  (sd_job_valid),
    .sd_job_trk    (sd_job_trk),
    .sd_job_vec    (sd_job_vec),
    .sd_room       (sd_room),
    .sd_fwd_valid  (sd_fwd_valid),
    .sd_fwd_ready  (sd_fwd_ready),
    .sd_fwd_flit   (sd_fwd_flit),
    .sd_sent_valid (sd_sent_valid),
    .sd_sent_trk   (sd_sent_trk),
    .sd_done_valid (sd_done_valid),
    .sd_done_trk   (sd_done_trk),
    .tp_up_valid   (tp_up_valid),
    .tp_up_trk     (tp_up_trk),
    .tp_up_next    (tp_up_next),
    .tp_up_w_inv   (tp_up_w_inv),
    .an_rsp_valid  (an_rsp_valid),
    .an_rsp_trk    (an_rsp_trk),
    .an_rsp_client (u_owner.ri_client),
    .an_dat_valid  (an_dat_valid),
    .an_dat_trk    (an_dat_trk),
    .an_dat_client (u_owner.di_client),
    .fmode         (u_trk.fmode_all),
    .st_all        (u_trk.u_ent.st_all),
    .done_vec      (u_trk.u_ent.main_done | u_trk.u_ent.vic_done),
    .alloc         (u_trk.alloc),
    .alloc_idx     (u_trk.alloc_idx),
    .iss_sel       (u_trk.iss_sel),
    .inst_now      (u_trk.inst_now),
    .mnt_vec       (u_trk.u_ent.mnt_vec),
    .rsp_take      (u_trk.rsp_take),
    .drsp_take     (u_trk.drsp_take),
    .mdone_take    (u_trk.mdone_take),
    .vdone_gnt     (u_trk.vdone_gnt),
    .vdone_req     (u_trk.vdone_req),
    .bt_last_sure  (u_trk.bt_last_sure),
    .bt_last       (u_trk.bt_last),
    .tp_up_w_vdp   (tp_up_w_vdp),
    .tp_up_vb_valid(tp_up_vb_valid),
    .tp_up_vic_act (tp_up_vic_act),
    .w_b_vec       (u_trk.u_ent.w_b_vec),
    .cnt_q         (u_trk.u_ent.cnt_q),
    .hold_q        (u_trk.u_ent.hold_q),
    .w_inv_q       (u_trk.u_ent.w_inv_q),
    .w_dp_q        (u_trk.u_ent.w_dp_q),
    .w_own_q       (u_trk.u_ent.w_own_q),
    .w_fill_q      (u_trk.u_ent.w_fill_q),
    .w_vdp_q       (u_trk.u_ent.w_vdp_q),
    .vact_q        (u_trk.u_ent.vact_q),
    .hvic_q        (u_trk.u_ent.hvic_q),
    .vb_valid_q    (u_trk.u_ent.vb_valid_q)
);
