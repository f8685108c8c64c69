// ============================================================================
// shn_llc_shr_prop.sv : Inv fan-out and ack count proof
// ============================================================================

module shn_llc_shr_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12,
    parameter NUM_VBUFS    = 2,
    parameter COVER        = 0
) (
    clk,
    rst_n,
    symbolic,
    slice_id,
    sd_job_vec,
    sd_fwd_ready,
    alloc,
    alloc_idx,
    alloc_payload,
    alloc_op,
    alloc_wmask,
    alloc_laddr,
    iss_sel,
    rsp_take,
    drsp_take,
    vdone_gnt,
    mnt_vec,
    w_b_vec,
    mdone_take,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_after,
    tp_up_hold_words,
    tp_up_w_dp,
    tp_up_w_inv,
    tp_up_w_fill,
    tp_up_w_vdp,
    tp_up_vic_act,
    tp_up_vb_valid,
    tp_up_laddr,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    an_rsp_valid,
    an_rsp_trk,
    an_rsp_op,
    an_rsp_client,
    an_dat_valid,
    an_dat_trk,
    an_dat_client,
    bt_valid,
    bt_trk,
    bt_last,
    bt_last_sure,
    ms_wpt_free
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam CNT_W = 7;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire [TRK_W-1:0] symbolic;
  input wire [MSG_SLICE_W-1:0] slice_id;
  input wire [NUM_CLIENTS-1:0] sd_job_vec;
  input wire sd_fwd_ready;
  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire alloc_payload;
  input wire [2:0] alloc_op;
  input wire [WORDS-1:0] alloc_wmask;
  input wire [LADDR_W-1:0] alloc_laddr;
  input wire [NT-1:0] iss_sel;
  input wire [NT-1:0] rsp_take;
  input wire [NT-1:0] drsp_take;
  input wire [NT-1:0] vdone_gnt;
  input wire [NT-1:0] mnt_vec;
  input wire [NT-1:0] w_b_vec;
  input wire [NT-1:0] mdone_take;
  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire [AF_W-1:0] tp_up_after;
  input wire [WORDS-1:0] tp_up_hold_words;
  input wire tp_up_w_dp;
  input wire tp_up_w_inv;
  input wire tp_up_w_fill;
  input wire tp_up_w_vdp;
  input wire tp_up_vic_act;
  input wire tp_up_vb_valid;
  input wire [LADDR_W-1:0] tp_up_laddr;
  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire an_rsp_valid;
  input wire [TRK_W-1:0] an_rsp_trk;
  input wire [3:0] an_rsp_op;
  input wire [CLIENT_W-1:0] an_rsp_client;
  input wire an_dat_valid;
  input wire [TRK_W-1:0] an_dat_trk;
  input wire [CLIENT_W-1:0] an_dat_client;
  input wire bt_valid;
  input wire [TRK_W-1:0] bt_trk;
  input wire bt_last;
  input wire bt_last_sure;
  input wire ms_wpt_free;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  // The Inv job of a pass is pushed with its T3 update, so the job fields
  // come from the update.

  wire               sd_job_valid = tp_up_valid && (tp_up_next == NX_WAIT) && tp_up_w_inv;
  wire               sd_room;
  wire               sd_fwd_valid;
  wire [  FWD_W-1:0] sd_fwd_flit;
  wire               sd_sent_valid;
  wire [  TRK_W-1:0] sd_sent_trk;
  wire               sd_done_valid;
  wire [  TRK_W-1:0] sd_done_trk;
  wire [NT*TS_W-1:0] st_all;
  wire [     NT-1:0] ans_ok_all;
  wire [     NT-1:0] inst_now;

  shn_llc_shr #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .SHARERS_EN  (1)
  ) u_shr (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .sd_rd_en     (1'b0),
      .sd_rd_set    ({SET_W{1'b0}}),
      .sd_rd_row    (),
      .sd_wr_en     (1'b0),
      .sd_wr_set    ({SET_W{1'b0}}),
      .sd_wr_row    ({(NUM_WAYS * NUM_CLIENTS) {1'b0}}),
      .sd_job_valid (sd_job_valid),
      .sd_job_trk   (tp_up_trk),
      .sd_job_laddr (tp_up_laddr),
      .sd_job_vec   (sd_job_vec),
      .sd_room      (sd_room),
      .sd_fwd_valid (sd_fwd_valid),
      .sd_fwd_ready (sd_fwd_ready),
      .sd_fwd_flit  (sd_fwd_flit),
      .sd_sent_valid(sd_sent_valid),
      .sd_sent_trk  (sd_sent_trk),
      .sd_done_valid(sd_done_valid),
      .sd_done_trk  (sd_done_trk),
      .ev_inv       ()
  );

  // No pass parks for room and no victim owns a word here, so the room
  // waiters and the word state are left out and their outputs tied to zero.
  shn_llc_trk_ent #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS)
  ) u_ent (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .alloc_payload   (alloc_payload),
      .alloc_op        (alloc_op),
      .alloc_wmask     (alloc_wmask),
      .alloc_laddr     (alloc_laddr),
      .alloc_src       ({CLIENT_W{1'b0}}),
      .alloc_txn       (8'd0),
      .alloc_amo_op    (3'd0),
      .alloc_amo_size  (1'b0),
      .alloc_cwait     ({NT{1'b0}}),
      .alloc_mnt       (1'b0),
      .alloc_way       ({WAY_W{1'b0}}),
      .iss_sel         (iss_sel),
      .rsp_take        (rsp_take),
      .drsp_take       (drsp_take),
      .vdone_gnt       (vdone_gnt),
      .mnt_vec         (mnt_vec),
      .w_b_vec         (w_b_vec),
      .mdone_take      (mdone_take),
      .room_wait       ({NT{1'b0}}),
      .vmiss_all       ({NT * WORDS{1'b0}}),
      .tp_up_valid     (tp_up_valid),
      .tp_up_trk       (tp_up_trk),
      .tp_up_next      (tp_up_next),
      .tp_up_after     (tp_up_after),
      .tp_up_rsp_op    (4'd0),
      .tp_up_rsp_err   (4'd0),
      .tp_up_dep       ({NT{1'b0}}),
      .tp_up_wpt       (1'b0),
      .tp_up_retry_way (1'b0),
      .tp_up_hold_words(tp_up_hold_words),
      .tp_up_park_hold (1'b0),
      .tp_up_w_dp      (tp_up_w_dp),
      .tp_up_w_own     (1'b0),
      .tp_up_w_inv     (tp_up_w_inv),
      .tp_up_w_fill    (tp_up_w_fill),
      .tp_up_w_vdp     (tp_up_w_vdp),
      .tp_up_way_valid (1'b0),
      .tp_up_way       ({WAY_W{1'b0}}),
      .tp_up_vic_act   (tp_up_vic_act),
      .tp_up_vic_laddr ({LADDR_W{1'b0}}),
      .tp_up_vb_valid  (tp_up_vb_valid),
      .tp_up_vb_id     ({VB_W{1'b0}}),
      .tp_up_vb_write  (1'b0),
      .tp_up_report    (1'b0),
      .tp_up_resolve   (1'b0),
      .tp_up_laddr     (tp_up_laddr),
      .dp_res_valid    (dp_res_valid),
      .dp_res_trk      (dp_res_trk),
      .dp_res_kind     (dp_res_kind),
      .dp_res_own_match({WORDS{1'b0}}),
      .oe_sent_valid   (1'b0),
      .oe_sent_trk     ({TRK_W{1'b0}}),
      .oe_done_valid   (1'b0),
      .oe_done_trk     ({TRK_W{1'b0}}),
      .oe_done_err     (1'b0),
      .sd_sent_valid   (sd_sent_valid),
      .sd_sent_trk     (sd_sent_trk),
      .sd_done_valid   (sd_done_valid),
      .sd_done_trk     (sd_done_trk),
      .an_rsp_valid    (an_rsp_valid),
      .an_rsp_trk      (an_rsp_trk),
      .an_rsp_op       (an_rsp_op),
      .an_dat_valid    (an_dat_valid),
      .an_dat_trk      (an_dat_trk),
      .pl_valid        (1'b0),
      .pl_trk          ({TRK_W{1'b0}}),
      .pl_last         (1'b0),
      .bt_valid        (bt_valid),
      .bt_trk          (bt_trk),
      .bt_last         (bt_last),
      .bt_last_sure    (bt_last_sure),
      .ms_wpt_free     (ms_wpt_free),
      .free_vec        (),
      .valid_vec       (),
      .hold_vec        (),
      .notiss_vec      (),
      .inst_now        (inst_now),
      .inst_base       (),
      .inst_fill       (),
      .opv_vec         (),
      .replay_ok       (),
      .order_ok        (),
      .look_idx        ({TRK_W{1'b0}}),
      .look_waits      (),
      .rsp_req         (),
      .drsp_req        (),
      .vpz_req         (),
      .vdone_req       (),
      .main_done       (),
      .st_all          (st_all),
      .op_all          (),
      .wmask_all       (),
      .laddr_all       (),
      .src_all         (),
      .txn_all         (),
      .amo_op_all      (),
      .amo_size_all    (),
      .reported_all    (),
      .hold_all        (),
      .hpark_all       (),
      .hvic_all        (),
      .way_valid_all   (),
      .way_all         (),
      .rsp_op_all      (),
      .rsp_err_all     (),
      .wbmiss_all      (),
      .err_owned_all   (),
      .vact_all        (),
      .vladdr_all      (),
      .vb_id_all       (),
      .vb_write_all    (),
      .ans_ok_all      (ans_ok_all),
      .payld_all       ()
  );

  // ---------------------------------------------------------------------------
  // Rules of the neighbouring units
  // ---------------------------------------------------------------------------
  // Allocation takes a free entry. Only a candidate issues, one per cycle
  // (age proof). A T3 update names an entry in its pass, and its Inv job is
  // pushed only with sd_room. Each response handshake, data response and
  // fill beat meets the entry in the state that asks for it (slice
  // checker). The owner engine passes an answer only to an entry whose count
  // is not zero (owner proof). Forwards are left out here, so no pass waits
  // for the owner engine, and a FwdData that arrives answers an Inv.

  integer i;
  reg [TS_W-1:0] state;

  always @(*) begin
    if (alloc) assume (st_all[alloc_idx*TS_W+:TS_W] == TS_FREE);
    assume ((iss_sel & (iss_sel - 1'b1)) == {NT{1'b0}});
    if (tp_up_valid) assume (st_all[tp_up_trk*TS_W+:TS_W] == TS_PIPE);
    if (sd_job_valid) assume (sd_room);
    if (an_rsp_valid) assume (ans_ok_all[an_rsp_trk]);
    if (an_dat_valid) assume (ans_ok_all[an_dat_trk]);
    if (dp_res_valid && dp_res_kind == DK_RESP) begin
      assume (st_all[dp_res_trk*TS_W+:TS_W] == TS_DPRSP);
    end
    if (bt_valid) assume (u_ent.w_fill_q[bt_trk]);
    if (bt_last_sure) assume (bt_valid && bt_last);
    if (tp_up_valid && (tp_up_w_vdp || tp_up_vb_valid)) assume (tp_up_vic_act);
    for (i = 0; i < NT; i = i + 1) begin
      state = st_all[i*TS_W+:TS_W];
      if (iss_sel[i]) begin
        assume (inst_now[i] || state == TS_NEW || state == TS_PARK || state == TS_COMMIT);
      end
      if (rsp_take[i]) assume ((state == TS_PULL || state == TS_RSP) && !mnt_vec[i]);
      if (drsp_take[i]) assume (state == TS_DRSP);
      if (mdone_take[i]) assume (state == TS_RSP && mnt_vec[i]);
      if (vdone_gnt[i]) assume (u_ent.vdone_req[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Symbolic tracker
  // ---------------------------------------------------------------------------
  // due_q holds the clients of the tracker's Inv job not yet sent, and
  // out_q the clients sent an Inv that has no ack yet. A client acks an
  // outstanding Inv once, with an InvAck (an_rsp_client names it) or with
  // the last flit of a FwdData (an_dat_client).

  reg  [NUM_CLIENTS-1:0] due_q;
  reg  [NUM_CLIENTS-1:0] out_q;

  wire                   inv_out = sd_fwd_valid && sd_fwd_ready;
  wire [   CLIENT_W-1:0] inv_dst = sd_fwd_flit[FWD_DST_LSB+:CLIENT_W];
  wire [      TRK_W-1:0] inv_trk = sd_fwd_flit[FWD_TRK_LSB+:TRK_W];
  wire [NUM_CLIENTS-1:0] inv_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << inv_dst;
  wire [NUM_CLIENTS-1:0] ack_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << an_rsp_client;
  wire                   inv_here = inv_out && inv_trk == symbolic;
  wire [NUM_CLIENTS-1:0] dat_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << an_dat_client;
  wire                   ack_here = an_rsp_valid && an_rsp_trk == symbolic;
  wire                   dat_here = an_dat_valid && an_dat_trk == symbolic;
  wire                   job_here = sd_job_valid && tp_up_trk == symbolic;
  wire [NUM_CLIENTS-1:0] due_next = due_q & ~(inv_here ? inv_bit : {NUM_CLIENTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= {NUM_CLIENTS{1'b0}};
      out_q <= {NUM_CLIENTS{1'b0}};
    end else begin
      due_q <= due_next | (job_here ? sd_job_vec : {NUM_CLIENTS{1'b0}});
      out_q <= (out_q | (inv_here ? inv_bit : {NUM_CLIENTS{1'b0}})) &
               ~(ack_here ? ack_bit : {NUM_CLIENTS{1'b0}}) &
               ~(dat_here ? dat_bit : {NUM_CLIENTS{1'b0}});
    end
  end

  reg [TRK_W-1:0] symbolic_q;

  always @(posedge clk) begin
    symbolic_q <= symbolic;
  end

  always @(*) begin
    if (started_q) assume (symbolic == symbolic_q);
    if (ack_here) assume (out_q[an_rsp_client]);
    if (dat_here) assume (out_q[an_dat_client]);
    if (ack_here && dat_here) assume (an_rsp_client != an_dat_client);
  end

  reg [CNT_W-1:0] out_count;
  integer c;

  always @(*) begin
    out_count = {CNT_W{1'b0}};
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin
      out_count = out_count + {{(CNT_W - 1) {1'b0}}, out_q[c]};
    end
  end

  wire [TS_W-1:0] sym_state = st_all[symbolic*TS_W+:TS_W];
  wire sym_done = u_ent.main_done[symbolic] || u_ent.vic_done[symbolic];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Inv fan-out
  a_inv_once :
  assert property (@(posedge clk) !rst_n || !inv_here || (due_q & inv_bit) != 0);

  a_inv_flit :
  assert property (@(posedge clk) !rst_n || !inv_out ||
      (sd_fwd_flit[FWD_OP_LSB+:FWD_OP_W] == FWD_INV &&
       sd_fwd_flit[FWD_WMASK_LSB+:WORDS] == {WORDS{1'b1}} &&
       sd_sent_valid && sd_sent_trk == inv_trk));

  a_inv_sent :
  assert property (@(posedge clk) !rst_n || !sd_sent_valid || inv_out);

  a_inv_all :
  assert property (@(posedge clk) !rst_n || !sd_done_valid || sd_done_trk != symbolic ||
      due_next == 0);

  // Inv-ack count
  a_ack_count :
  assert property (@(posedge clk) !rst_n || u_ent.cnt_q[symbolic] == out_count);

  a_ack_first :
  assert property (@(posedge clk) !rst_n || !sym_done || (out_q == 0 && due_q == 0));

  a_ack_wait :
  assert property (@(posedge clk) !rst_n || (due_q == 0 && out_q == 0) ||
      (sym_state == TS_WAIT && (due_q == 0 || u_ent.w_inv_q[symbolic])));

  // entry state and exit
  wire [CNT_W-1:0] sym_cnt = u_ent.cnt_q[symbolic];
  wire sym_flags = u_ent.w_inv_q[symbolic] || u_ent.w_dp_q[symbolic] || u_ent.w_fill_q[symbolic] ||
                   u_ent.w_vdp_q[symbolic] || u_ent.vact_q[symbolic];
  wire sym_ready = sym_state == TS_WAIT && sym_cnt == 0 && !u_ent.w_inv_q[symbolic] &&
                   !u_ent.w_dp_q[symbolic] && !u_ent.w_own_q[symbolic] && !u_ent.vact_q[symbolic] &&
                   !w_b_vec[symbolic] && !u_ent.w_fill_q[symbolic];
  reg sym_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_ready_q <= 1'b0;
    end else begin
      sym_ready_q <= sym_ready;
    end
  end

  a_free_clean :
  assert property (@(posedge clk) !rst_n || sym_state != TS_FREE ||
      (sym_cnt == 0 && !sym_flags && !u_ent.hvic_q[symbolic] && !u_ent.vb_valid_q[symbolic] &&
       u_ent.hold_q[symbolic] == 0));

  a_wait_only :
  assert property (@(posedge clk) !rst_n || !(sym_flags || sym_cnt != 0) || sym_state == TS_WAIT);

  a_wait_exit :
  assert property (@(posedge clk) !rst_n || !sym_ready_q || sym_state != TS_WAIT);

  // reachability
  reg acked_q;
  reg dat_acked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q     <= 1'b0;
      dat_acked_q <= 1'b0;
    end else begin
      if (ack_here) acked_q <= 1'b1;
      if (dat_here) dat_acked_q <= 1'b1;
    end
  end

  c_two_inv :
  cover property (@(posedge clk) rst_n && COVER && inv_here && due_q == {NUM_CLIENTS{1'b1}});

  c_ack_exit :
  cover property (@(posedge clk) rst_n && COVER && acked_q && u_ent.main_done[symbolic] &&
      sym_state == TS_WAIT);

  c_data_exit :
  cover property (@(posedge clk) rst_n && COVER && dat_acked_q && u_ent.main_done[symbolic] &&
      sym_state == TS_WAIT);

  c_victim_exit :
  cover property (@(posedge clk) rst_n && COVER && acked_q && u_ent.vic_done[symbolic]);

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The Inv job queue holds at most one job of the tracker, and due_q is the
  // part of its vector not yet sent. The tracker waits on w_inv exactly while
  // that job is queued.

  localparam SD_PTR_W = $clog2(SD_DEPTH);

  reg [SD_PTR_W-1:0] slot;
  reg [NUM_CLIENTS-1:0] queued_vec;
  reg [2:0] queued;
  integer k;

  always @(*) begin
    queued     = 3'd0;
    queued_vec = {NUM_CLIENTS{1'b0}};
    for (k = 0; k < SD_DEPTH; k = k + 1) begin
      slot = u_shr.g_shr.u_jobs.rd_ptr_q + k[SD_PTR_W-1:0];
      if (k < u_shr.g_shr.u_jobs.count_q &&
          u_shr.g_shr.u_jobs.entry_q[slot][TRK_W-1:0] == symbolic) begin
        queued = queued + 3'd1;
        queued_vec = u_shr.g_shr.u_jobs.entry_q[slot][TRK_W+LADDR_W+:NUM_CLIENTS] &
                     ((k == 0) ? ~u_shr.g_shr.sent_q : {NUM_CLIENTS{1'b1}});
      end
    end
  end

  a_queue_ptrs :
  assert property (@(posedge clk) !rst_n || (u_shr.g_shr.u_jobs.count_q <= SD_DEPTH &&
      u_shr.g_shr.u_jobs.wr_ptr_q == u_shr.g_shr.u_jobs.rd_ptr_q +
      u_shr.g_shr.u_jobs.count_q[SD_PTR_W-1:0] &&
      (u_shr.g_shr.u_jobs.count_q != 0 || u_shr.g_shr.sent_q == 0)));

  a_queue_job :
  assert property (@(posedge clk) !rst_n ||
      (queued <= 1 && (queued == 1) == u_ent.w_inv_q[symbolic] && due_q == queued_vec &&
       (due_q & out_q) == 0 &&
       (!u_ent.w_inv_q[symbolic] || sym_state == TS_WAIT)));

  a_hold_state :
  assert property (@(posedge clk) !rst_n || u_ent.hold_q[symbolic] == 0 || sym_state == TS_WAIT ||
      sym_state == TS_PARK || sym_state == TS_PIPE || sym_state == TS_COMMIT ||
      sym_state == TS_INSTALL);

  // The victim hold outlives the victim wait until the miss completes.
  a_vic_flags :
  assert property (@(posedge clk) !rst_n || ((!u_ent.vact_q[symbolic] || u_ent.hvic_q[symbolic]) &&
      (!u_ent.hvic_q[symbolic] || sym_state == TS_WAIT || sym_state == TS_COMMIT ||
       sym_state == TS_INSTALL || sym_state == TS_PIPE) &&
      (!(u_ent.w_vdp_q[symbolic] || u_ent.vb_valid_q[symbolic]) || u_ent.vact_q[symbolic])));

endmodule
