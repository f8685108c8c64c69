// ============================================================================
// shn_llc_owner_prop.sv : owner engine forward and answer proof
// ============================================================================

module shn_llc_owner_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12,
    parameter NUM_VBUFS    = 2,
    parameter LINE_OWNERS  = 32'h0000_0001,
    parameter CHECK        = 5'b01111
) (
    clk,
    rst_n,
    slice_id,
    rg_s_capable,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_vote,
    tk_op_all,
    tk_src_all,
    tk_laddr_all,
    tk_wmask_all,
    tk_fwd_all,
    tk_vic_laddr_all,
    tk_vic_owned_all,
    tk_vmode_all,
    tk_pl_ok_all,
    tk_fmode_all,
    oe_resv,
    sd_fwd_valid,
    sd_fwd_flit,
    np_fwdo_ready,
    np_rspi_valid,
    np_rspi_flit,
    np_dati_valid,
    np_dati_flit,
    lb_nw_gnt,
    tk_vpz_valid,
    inv_sent_valid,
    inv_sent_trk
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"
  `include "shn_state.vh"

  localparam NT = NUM_TRACKERS;
  localparam VOTE_W = WORDS * OWNID_W;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam MODEL_W = 5;
  localparam MODEL_MAX = 24;
  localparam STEP_W = 4;
  localparam DONE_BOUND = 2 * (NUM_CLIENTS + 1);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;
  input wire [NUM_CLIENTS-1:0] rg_s_capable;
  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [VOTE_W-1:0] dp_res_vote;
  input wire [NT*3-1:0] tk_op_all;
  input wire [NT*CLIENT_W-1:0] tk_src_all;
  input wire [NT*LADDR_W-1:0] tk_laddr_all;
  input wire [NT*WORDS-1:0] tk_wmask_all;
  input wire [NT*WORDS-1:0] tk_fwd_all;
  input wire [NT*LADDR_W-1:0] tk_vic_laddr_all;
  input wire [NT*WORDS-1:0] tk_vic_owned_all;
  input wire [NT-1:0] tk_vmode_all;
  input wire [NT-1:0] tk_pl_ok_all;
  input wire [NT-1:0] tk_fmode_all;
  input wire oe_resv;
  input wire sd_fwd_valid;
  input wire [FWD_W-1:0] sd_fwd_flit;
  input wire np_fwdo_ready;
  input wire np_rspi_valid;
  input wire [RSP_W-1:0] np_rspi_flit;
  input wire np_dati_valid;
  input wire [DAT_W-1:0] np_dati_flit;
  input wire lb_nw_gnt;
  input wire tk_vpz_valid;
  input wire inv_sent_valid;
  input wire [TRK_W-1:0] inv_sent_trk;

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
  // Unit under proof
  // ---------------------------------------------------------------------------
  // The tracker fields are free inputs, and every read port of the unit is
  // answered from them with the index it drives, as the tracker does.

  wire                  oe_room;
  wire                  sd_fwd_ready;
  wire                  np_fwdo_valid;
  wire [     FWD_W-1:0] np_fwdo_flit;
  wire                  oe_sent_valid;
  wire [     TRK_W-1:0] oe_sent_trk;
  wire                  oe_done_valid;
  wire                  oe_done_err;
  wire                  oe_left_valid;
  wire [     TRK_W-1:0] oe_left_trk;
  wire [     WORDS-1:0] oe_left_words;
  wire                  np_rspi_pop;
  wire                  np_dati_pop;
  wire                  an_rsp_valid;
  wire [     TRK_W-1:0] an_rsp_trk;
  wire [           3:0] an_rsp_op;
  wire                  an_dat_valid;
  wire [     TRK_W-1:0] an_dat_trk;
  wire                  lb_nw_valid;
  wire                  pz_valid;
  wire [        NT-1:0] tk_ans_ok_all;
  wire [     TRK_W-1:0] oe_ri_trk;
  wire [     TRK_W-1:0] oe_di_trk;
  reg  [MODEL_W*NT-1:0] count_q;

  shn_llc_owner #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_OWNERS (LINE_OWNERS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .rg_s_capable      (rg_s_capable),
      .dp_res_valid      (dp_res_valid),
      .dp_res_trk        (dp_res_trk),
      .dp_res_kind       (dp_res_kind),
      .dp_res_poison     ({GRANULES{1'b0}}),
      .dp_res_vote       (dp_res_vote),
      .tk_res_op         (tk_op_all[dp_res_trk*3+:3]),
      .tk_res_src        (tk_src_all[dp_res_trk*CLIENT_W+:CLIENT_W]),
      .tk_res_laddr      (tk_laddr_all[dp_res_trk*LADDR_W+:LADDR_W]),
      .tk_res_wmask      (tk_wmask_all[dp_res_trk*WORDS+:WORDS]),
      .tk_res_fwd        (tk_fwd_all[dp_res_trk*WORDS+:WORDS]),
      .tk_res_vic_laddr  (tk_vic_laddr_all[dp_res_trk*LADDR_W+:LADDR_W]),
      .tk_res_vic_owned  (tk_vic_owned_all[dp_res_trk*WORDS+:WORDS]),
      .tk_res_vb_id      ({VB_W{1'b0}}),
      .oe_ri_trk         (oe_ri_trk),
      .tk_ri_op          (tk_op_all[oe_ri_trk*3+:3]),
      .tk_ri_vmode       (tk_vmode_all[oe_ri_trk]),
      .tk_ri_ans_ok      (tk_ans_ok_all[oe_ri_trk]),
      .tk_ri_fmode       (tk_fmode_all[oe_ri_trk]),
      .tk_ri_vb_id       ({VB_W{1'b0}}),
      .oe_di_trk         (oe_di_trk),
      .tk_di_op          (tk_op_all[oe_di_trk*3+:3]),
      .tk_di_be          ({LINE_BYTES{1'b0}}),
      .tk_di_vmode       (tk_vmode_all[oe_di_trk]),
      .tk_di_ans_ok      (tk_ans_ok_all[oe_di_trk]),
      .tk_di_pl_ok       (tk_pl_ok_all[oe_di_trk]),
      .tk_di_fmode       (tk_fmode_all[oe_di_trk]),
      .tk_di_vb_id       ({VB_W{1'b0}}),
      .oe_resv           (oe_resv),
      .oe_room           (oe_room),
      .sd_fwd_valid      (sd_fwd_valid),
      .sd_fwd_ready      (sd_fwd_ready),
      .sd_fwd_flit       (sd_fwd_flit),
      .np_fwdo_valid     (np_fwdo_valid),
      .np_fwdo_ready     (np_fwdo_ready),
      .np_fwdo_flit      (np_fwdo_flit),
      .oe_sent_valid     (oe_sent_valid),
      .oe_sent_trk       (oe_sent_trk),
      .oe_done_valid     (oe_done_valid),
      .oe_done_trk       (),
      .oe_done_err       (oe_done_err),
      .oe_done_sown_valid(),
      .oe_done_sown      (),
      .oe_left_valid     (oe_left_valid),
      .oe_left_trk       (oe_left_trk),
      .oe_left_words     (oe_left_words),
      .np_rspi_valid     (np_rspi_valid),
      .np_rspi_flit      (np_rspi_flit),
      .np_rspi_pop       (np_rspi_pop),
      .np_dati_valid     (np_dati_valid),
      .np_dati_flit      (np_dati_flit),
      .np_dati_pop       (np_dati_pop),
      .an_rsp_valid      (an_rsp_valid),
      .an_rsp_trk        (an_rsp_trk),
      .an_rsp_op         (an_rsp_op),
      .an_rsp_wmask      (),
      .an_dat_valid      (an_dat_valid),
      .an_dat_trk        (an_dat_trk),
      .an_dat_keeps      (),
      .pl_valid          (),
      .pl_trk            (),
      .pl_chunk          (),
      .pl_be             (),
      .pl_last           (),
      .pz_valid          (pz_valid),
      .pz_trk            (),
      .pz_gran           (),
      .ax_valid          (),
      .ax_trk            (),
      .ax_words          (),
      .lb_nw_valid       (lb_nw_valid),
      .lb_nw_gnt         (lb_nw_gnt),
      .lb_nw_trk         (),
      .lb_nw_chunk       (),
      .lb_nw_be          (),
      .lb_nw_amo         (),
      .lb_nw_data        (),
      .lb_nw_poison      (),
      .tk_vpz_valid      (tk_vpz_valid),
      .tk_vpz_gnt        (),
      .tk_vpz_id         ({VB_W{1'b0}}),
      .tk_vpz_words      ({WORDS{1'b0}}),
      .ms_vbw_valid      (),
      .ms_vbw_id         (),
      .ms_vbw_wmask      (),
      .ms_vbw_res        (),
      .ms_vbw_dat        (),
      .ms_vbw_zero       (),
      .ms_vbw_poison     (),
      .ev_fwd            (),
      .ev_rvk            (),
      .log_proto_valid   (),
      .log_proto_client  (),
      .log_proto_trk     ()
  );

  wire at_head = !u_dut.empty;

  // ---------------------------------------------------------------------------
  // Tag pipeline rules
  // ---------------------------------------------------------------------------
  // T3 reserves a job slot only while oe_room is set, and a data result
  // becomes a job only after its reservation, so the job queue never
  // overflows.
  // The Inv fan-out offers only Inv flits and lets go of one only when it is
  // taken, and the RSP and DAT queue heads stay until popped, as the link
  // proofs show. A line buffer grant answers a write request.

  reg sd_wait_q;
  reg [FWD_W-1:0] sd_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_wait_q <= 1'b0;
    end else begin
      sd_wait_q <= sd_fwd_valid && !sd_fwd_ready;
    end
  end

  always @(posedge clk) begin
    sd_held_q <= sd_fwd_flit;
  end

  reg rsp_wait_q;
  reg dat_wait_q;
  reg [RSP_W-1:0] rsp_held_q;
  reg [DAT_W-1:0] dat_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait_q <= 1'b0;
      dat_wait_q <= 1'b0;
    end else begin
      rsp_wait_q <= np_rspi_valid && !np_rspi_pop;
      dat_wait_q <= np_dati_valid && !np_dati_pop;
    end
  end

  always @(posedge clk) begin
    rsp_held_q <= np_rspi_flit;
    dat_held_q <= np_dati_flit;
  end

  always @(*) begin
    assume (!oe_resv || oe_room);
    assume (!u_dut.push || (u_dut.resv_q != 0));
    assume (sd_fwd_flit[FWD_OP_LSB+:FWD_OP_W] == FWD_INV);
    if (started_q && rst_n && sd_wait_q) begin
      assume (sd_fwd_valid && (sd_fwd_flit == sd_held_q));
    end
    assume (!lb_nw_gnt || lb_nw_valid);
    if (started_q && rst_n && rsp_wait_q) begin
      assume (np_rspi_valid && (np_rspi_flit == rsp_held_q));
    end
    if (started_q && rst_n && dat_wait_q) begin
      assume (np_dati_valid && (np_dati_flit == dat_held_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Answer count model
  // ---------------------------------------------------------------------------
  // The model counts forwards and Inv flits sent for each tracker less the
  // answers passed on, as the tracker entry does, and drives tk_ans_ok_all
  // from the count. The Inv fan-out sends are free (inv_sent_*). Traces with
  // more than MODEL_MAX answers outstanding for one tracker are left out,
  // and the slice checker bounds the real count by WORDS + NUM_CLIENTS.

  // An internal NotOwner is counted as sent in its own cycle.
  integer               t;
  reg     [MODEL_W-1:0] count_now;
  reg     [MODEL_W-1:0] count_next;
  reg     [     NT-1:0] ans_ok;
  reg                   count_under;
  reg                   count_two;
  reg                   sent_t;

  always @(*) begin
    count_under = 1'b0;
    count_two   = 1'b0;
    for (t = 0; t < NT; t = t + 1) begin
      count_now = count_q[t*MODEL_W+:MODEL_W];
      sent_t = oe_sent_valid && (oe_sent_trk == t);
      ans_ok[t] = (count_now != {MODEL_W{1'b0}});
      if (((an_rsp_valid && an_rsp_trk == t) || (an_dat_valid && an_dat_trk == t)) &&
          (count_now == {MODEL_W{1'b0}}) && !sent_t) begin
        count_under = 1'b1;
      end
      if (an_rsp_valid && an_rsp_trk == t && an_dat_valid && an_dat_trk == t &&
          ({1'b0, count_now} + {{MODEL_W{1'b0}}, sent_t}) < 2) begin
        count_two = 1'b1;
      end
    end
  end

  assign tk_ans_ok_all = ans_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(MODEL_W * NT) {1'b0}};
    end else begin
      for (t = 0; t < NT; t = t + 1) begin
        count_next = count_q[t*MODEL_W+:MODEL_W]
            + {{(MODEL_W - 1) {1'b0}}, (oe_sent_valid && oe_sent_trk == t)}
            + {{(MODEL_W - 1) {1'b0}}, (inv_sent_valid && inv_sent_trk == t)}
            - {{(MODEL_W - 1) {1'b0}}, (an_rsp_valid && an_rsp_trk == t)}
            - {{(MODEL_W - 1) {1'b0}}, (an_dat_valid && an_dat_trk == t)};
        count_q[t*MODEL_W+:MODEL_W] <= count_next;
      end
    end
  end

  always @(*) begin
    for (t = 0; t < NT; t = t + 1) begin
      assume (count_q[t*MODEL_W+:MODEL_W] <= MODEL_MAX);
    end
  end

  // ---------------------------------------------------------------------------
  // Client answer rule
  // ---------------------------------------------------------------------------
  // With CHECK[2] a client answers only a forward or Inv that is outstanding,
  // once, so the answer flits at the two queue heads never exceed the count of
  // their tracker. A FwdData flit of any chunk stands for its answer.

  wire [TRK_W-1:0] ri_trk = np_rspi_flit[RSP_TRK_LSB+:TRK_W];
  wire [3:0] ri_op = np_rspi_flit[RSP_OP_LSB+:RSP_OP_W];
  wire ri_answer = (ri_op == RSP_FWDACK) || (ri_op == RSP_INVACK) || (ri_op == RSP_NOTOWNER);
  wire [TRK_W-1:0] di_trk = np_dati_flit[DAT_TRK_LSB+:TRK_W];
  wire di_fwddata = (np_dati_flit[DAT_OP_LSB+:DAT_OP_W] == DAT_FWDDATA);
  wire di_last = np_dati_flit[DAT_LAST_LSB];

  reg [1:0] claim;
  always @(*) begin
    if (CHECK[2]) begin
      for (t = 0; t < NT; t = t + 1) begin
        claim = {1'b0, (np_rspi_valid && ri_answer && ri_trk == t)} +
                {1'b0, (np_dati_valid && di_fwddata && di_trk == t)};
        assume ({{(MODEL_W - 2) {1'b0}}, claim} <= count_q[t*MODEL_W+:MODEL_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head job history
  // ---------------------------------------------------------------------------
  // Words of the head job already forwarded, answered NotOwner inside the
  // unit or left with their owner, and the FWD-ready cycles it has spent at
  // the head. Words whose vote names no client take one step of their own.

  reg  [      WORDS-1:0] fwded_q;
  reg  [      WORDS-1:0] left_q;
  reg  [     STEP_W-1:0] ready_cycles_q;
  reg  [     STEP_W-1:0] steps_q;
  reg  [     STEP_W-1:0] stall_q;
  reg  [NUM_CLIENTS-1:0] owners_q;
  reg                    void_q;

  wire                   fwd_out = np_fwdo_valid && np_fwdo_ready;
  wire                   fwd_inv = (np_fwdo_flit[FWD_OP_LSB+:FWD_OP_W] == FWD_INV);
  wire                   fwd_job = fwd_out && !fwd_inv;
  wire [      WORDS-1:0] out_mask = np_fwdo_flit[FWD_WMASK_LSB+:WORDS];
  wire [   CLIENT_W-1:0] out_dst = np_fwdo_flit[FWD_DST_LSB+:CLIENT_W];
  wire [      TRK_W-1:0] out_trk = np_fwdo_flit[FWD_TRK_LSB+:TRK_W];
  wire [    LADDR_W-1:0] out_laddr = np_fwdo_flit[FWD_LADDR_LSB+:LADDR_W];
  wire                   void_go = u_dut.void_go;
  wire [      WORDS-1:0] sent_now = fwd_job ? out_mask : void_go ? u_dut.fwd_mask : {WORDS{1'b0}};
  wire [      WORDS-1:0] left_now = oe_left_valid ? oe_left_words : {WORDS{1'b0}};
  wire                   advance = u_dut.advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwded_q        <= {WORDS{1'b0}};
      left_q         <= {WORDS{1'b0}};
      ready_cycles_q <= {STEP_W{1'b0}};
      steps_q        <= {STEP_W{1'b0}};
      stall_q        <= {STEP_W{1'b0}};
      owners_q       <= {NUM_CLIENTS{1'b0}};
      void_q         <= 1'b0;
    end else if (!at_head || oe_done_valid) begin
      fwded_q        <= {WORDS{1'b0}};
      left_q         <= {WORDS{1'b0}};
      ready_cycles_q <= {STEP_W{1'b0}};
      steps_q        <= {STEP_W{1'b0}};
      stall_q        <= {STEP_W{1'b0}};
      owners_q       <= {NUM_CLIENTS{1'b0}};
      void_q         <= 1'b0;
    end else begin
      fwded_q <= fwded_q | sent_now;
      left_q  <= left_q | left_now;
      if (np_fwdo_ready && ready_cycles_q != {STEP_W{1'b1}}) begin
        ready_cycles_q <= ready_cycles_q + 1'b1;
      end
      if (advance) begin
        steps_q <= steps_q + 1'b1;
        stall_q <= {STEP_W{1'b0}};
        if (u_dut.cur_void) begin
          void_q <= 1'b1;
        end else begin
          owners_q <= owners_q | ({{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << u_dut.cur_owner);
        end
      end else if (np_fwdo_ready && stall_q != {STEP_W{1'b1}}) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  reg owner_ok;
  reg owners_gone;
  reg [STEP_W-1:0] owner_count;
  integer w;
  integer c;

  always @(*) begin
    owner_ok    = 1'b1;
    owners_gone = 1'b1;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (out_mask[w] && (u_dut.h_owner[w*CLIENT_W+:CLIENT_W] != out_dst)) begin
        owner_ok = 1'b0;
      end
      if (u_dut.remain[w] && (u_dut.h_void[w] ? void_q : owners_q[u_dut.h_owner[w*CLIENT_W+:CLIENT_W]])) begin
        owners_gone = 1'b0;
      end
    end
    owner_count = {{(STEP_W - 1) {1'b0}}, void_q};
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin
      owner_count = owner_count + {{(STEP_W - 1) {1'b0}}, owners_q[c]};
    end
  end

  wire [WORDS-1:0] done_words = fwded_q | left_q | sent_now | left_now;

  // Stored fields of every queued job
  // The first owner and the ReqS test are taken when the job is pushed, so
  // they must agree with its words and votes for the forward properties to
  // be inductive.
  localparam J_WORDS_LSB = TRK_W + 1;
  localparam J_VOTE_LSB = J_WORDS_LSB + WORDS;
  localparam J_OP_LSB = J_VOTE_LSB + VOTE_W;
  localparam J_LEAD_LSB = J_OP_LSB + 3 + CLIENT_W + LADDR_W + WORDS;
  localparam Q_PTR_W = $clog2(OE_DEPTH);

  reg jobs_ok;
  reg [CLIENT_W-1:0] job_lead;
  reg job_single;
  reg [J_LEAD_LSB+CLIENT_W:0] job;
  integer j;
  integer jw;

  always @(*) begin
    jobs_ok = 1'b1;
    for (j = 0; j < OE_DEPTH; j = j + 1) begin
      job = u_dut.u_jobs.entry_q[j];
      job_lead = {CLIENT_W{1'b0}};
      for (jw = WORDS - 1; jw >= 0; jw = jw - 1) begin
        if (job[J_WORDS_LSB+jw]) begin
          job_lead = job[J_VOTE_LSB+jw*OWNID_W+:CLIENT_W];
        end
      end
      job_single = 1'b1;
      for (jw = 0; jw < WORDS; jw = jw + 1) begin
        if (job[J_WORDS_LSB+jw] && (({1'b0, job[J_VOTE_LSB+jw*OWNID_W+:OWNID_W]} >=
            NUM_CLIENTS[OWNID_W:0]) || (job[J_VOTE_LSB+jw*OWNID_W+:CLIENT_W] != job_lead))) begin
          job_single = 1'b0;
        end
      end
      if ((Q_PTR_W'(j - u_dut.u_jobs.rd_ptr_q) < u_dut.u_jobs.count_q) &&
          ((job[J_LEAD_LSB+:CLIENT_W] != job_lead) || (job[J_LEAD_LSB+CLIENT_W] !=
          (!job[TRK_W] && (job[J_OP_LSB+:3] == REQ_S) &&
           (job[J_WORDS_LSB+:WORDS] == {WORDS{1'b1}}) && job_single)))) begin
        jobs_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // forwards and RvkO
  a_fwd_owner :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !fwd_job || owner_ok);

  a_fwd_client :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !fwd_job ||
      (out_mask & u_dut.h_void) == 0);

  a_fwd_job :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !fwd_job ||
      (at_head && out_trk == u_dut.h_trk && out_laddr == u_dut.h_laddr && out_mask != 0));

  a_fwd_once :
  assert property (@(posedge clk) !rst_n || !CHECK[0] ||
      ((sent_now & ~u_dut.h_words) == 0 && (left_now & ~u_dut.h_words) == 0 &&
       (sent_now & left_now) == 0 && ((sent_now | left_now) & (fwded_q | left_q)) == 0));

  a_job_whole :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !oe_done_valid || oe_done_err ||
      done_words == u_dut.h_words);

  a_sent_count :
  assert property (@(posedge clk) !rst_n || !CHECK[0] ||
      (oe_sent_valid == (fwd_job || void_go) && (!fwd_job || oe_sent_trk == out_trk) &&
       (!void_go || oe_sent_trk == u_dut.h_trk) &&
       (!oe_left_valid || oe_left_trk == u_dut.h_trk)));

  a_inv_pass :
  assert property (@(posedge clk) !rst_n || !CHECK[0] ||
      (sd_fwd_ready == (fwd_out && fwd_inv)) && (!sd_fwd_ready || np_fwdo_flit == sd_fwd_flit));

  // progress
  a_done_bound :
  assert property (@(posedge clk) !rst_n || !CHECK[3] || ready_cycles_q < DONE_BOUND);

  // Each step takes every remaining word of one owner and loses at most one
  // ready cycle to an Inv. These helpers make the bound inductive.
  a_step_owner :
  assert property (@(posedge clk) !rst_n || !CHECK[3] ||
      (owners_gone && steps_q == owner_count && steps_q <= NUM_CLIENTS));

  a_step_stall :
  assert property (@(posedge clk) !rst_n || !CHECK[3] ||
      (ready_cycles_q <= 2 * steps_q + stall_q && stall_q <= 1 &&
       (stall_q == 0 || (at_head && !u_dut.inv_first_q && !(u_dut.wait_q && u_dut.wait_inv_q)))));

  a_wait_kept :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !u_dut.wait_q ||
      (u_dut.wait_inv_q ? sd_fwd_valid : u_dut.oe_fwd_valid));

  // The job queue pointers agree with its count, as the FIFO proof shows.
  a_queue_ptrs :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || (u_dut.u_jobs.count_q <= OE_DEPTH &&
      u_dut.u_jobs.wr_ptr_q == u_dut.u_jobs.rd_ptr_q + u_dut.u_jobs.count_q[$clog2(
      OE_DEPTH
  )-1:0]));

  a_job_fields :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || jobs_ok);

  // The head history matches the sent words of the unit. This helper
  // makes the forward properties inductive.
  a_history :
  assert property (@(posedge clk) !rst_n || !CHECK[0] ||
      ((fwded_q & left_q) == 0 && (at_head ? ((fwded_q | left_q) == u_dut.sent_q &&
       (u_dut.sent_q & ~u_dut.h_words) == 0) : (u_dut.sent_q == 0 && fwded_q == 0 && left_q == 0))));

  // answer accounting
  a_count_floor :
  assert property (@(posedge clk) !rst_n || !CHECK[1] || (!count_under && !count_two));

  a_answer_trk :
  assert property (@(posedge clk) !rst_n || !CHECK[1] ||
      ((!an_rsp_valid || (np_rspi_pop && ri_answer && an_rsp_trk == ri_trk) ||
        (void_go && an_rsp_trk == u_dut.h_trk)) &&
       (!an_dat_valid || (np_dati_pop && di_fwddata && di_last && an_dat_trk == di_trk))));

  a_answer_kept :
  assert property (@(posedge clk) !rst_n || !CHECK[2] ||
      ((!(np_rspi_pop && ri_answer) || an_rsp_valid) &&
       (!(np_dati_pop && di_fwddata) || (u_dut.di_ok && (!di_last || an_dat_valid)))));

  // An answer to a tracker with no forward out is its InvAck. The data of a
  // FwdData that answers an Inv goes to neither buffer and marks no poison.
  a_inv_answer :
  assert property (@(posedge clk) !rst_n || !CHECK[2] ||
      ((!an_rsp_valid || void_go || tk_fmode_all[ri_trk] || an_rsp_op == RSP_INVACK) &&
       (!np_dati_valid || !di_fwddata || tk_fmode_all[di_trk] ||
        (!lb_nw_valid && !pz_valid && !u_dut.vbw_dat))));

  // reachability
  c_two_steps :
  cover property (@(posedge clk) rst_n && CHECK[4] && oe_done_valid && fwd_job && steps_q == 1);

  c_clash :
  cover property (@(posedge clk) rst_n && CHECK[4] && u_dut.di_clash && an_rsp_valid);

  c_void_step :
  cover property (@(posedge clk) rst_n && CHECK[4] && oe_done_valid && void_go && steps_q == 1);

  c_inv_data :
  cover property (@(posedge clk) rst_n && CHECK[4] && an_dat_valid && !tk_fmode_all[an_dat_trk]);

  c_inv_between :
  cover property (@(posedge clk) rst_n && CHECK[4] && fwd_out && fwd_inv && steps_q == 1);

endmodule
