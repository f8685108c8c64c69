// ============================================================================
// tb_mesi_tu.sv : MESI translation unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_mesi_tu #(
    parameter LINE_BYTES = 64
);

  localparam PADDR_WIDTH = 48;
  localparam NUM_SLICES = 4;
  localparam CLIENT_ID = 3;
  localparam LINES_IN_FLIGHT = 4;
  localparam WB_DEPTH = 2;
  localparam L1_ID_W = 8;
  localparam FWD_DEPTH = 4;
  localparam RSP_DEPTH = 4;
  localparam DAT_DEPTH = 8;

  `include "shn_msg.vh"
  `include "shn_home.vh"
  `include "shn_tu.vh"

  localparam NL = 8;
  localparam W = TU_WORDS;
  localparam C = TU_CHUNKS;
  localparam G = TU_GRANULES;
  localparam HOME_GEN = 4;
  localparam HOME_WB = 2;
  localparam HOME_RSP = 4;
  localparam HOME_DAT = 4;
  localparam [W-1:0] ALL = {W{1'b1}};

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  logic l1_req_valid;
  logic l1_req_ready;
  logic [1:0] l1_req_op;
  logic [TU_LADDR_W-1:0] l1_req_laddr;
  logic [L1_ID_W-1:0] l1_req_id;
  logic [TU_LINE_W-1:0] l1_req_data;
  logic [G-1:0] l1_req_poison;
  logic l1_rsp_valid;
  logic [L1_ID_W-1:0] l1_rsp_id;
  logic [1:0] l1_rsp_op;
  logic [TU_LINE_W-1:0] l1_rsp_data;
  logic l1_rsp_install;
  logic l1_rsp_err;
  logic [G-1:0] l1_rsp_poison;
  logic l1_snp_valid;
  logic l1_snp_ready;
  logic [1:0] l1_snp_op;
  logic [TU_LADDR_W-1:0] l1_snp_laddr;
  logic l1_sna_valid;
  logic l1_sna_had;
  logic [TU_LINE_W-1:0] l1_sna_data;
  logic [G-1:0] l1_sna_poison;
  logic mtu_proto_err;
  logic mtu_quiesce = 1'b0;
  logic mtu_quiet;
  logic lnk_rdy_o;
  logic lnk_rdy_i;
  logic lnk_req_valid;
  logic [REQ_W-1:0] lnk_req_flit;
  logic lnk_req_crd_gen;
  logic lnk_req_crd_wb;
  logic lnk_rspo_valid;
  logic [RSP_W-1:0] lnk_rspo_flit;
  logic lnk_rspo_crd;
  logic lnk_dato_valid;
  logic [DAT_W-1:0] lnk_dato_flit;
  logic lnk_dato_crd;
  logic lnk_fwd_valid;
  logic [FWD_W-1:0] lnk_fwd_flit;
  logic lnk_fwd_crd;
  logic lnk_rspi_valid;
  logic [RSP_W-1:0] lnk_rspi_flit;
  logic lnk_rspi_crd;
  logic lnk_dati_valid;
  logic [DAT_W-1:0] lnk_dati_flit;
  logic lnk_dati_crd;

  shn_mesi_tu #(
      .CLIENT_ID      (CLIENT_ID),
      .NUM_SLICES     (NUM_SLICES),
      .LINE_BYTES     (LINE_BYTES),
      .PADDR_WIDTH    (PADDR_WIDTH),
      .LINES_IN_FLIGHT(LINES_IN_FLIGHT),
      .WB_DEPTH       (WB_DEPTH),
      .L1_ID_W        (L1_ID_W),
      .FWD_DEPTH      (FWD_DEPTH),
      .RSP_DEPTH      (RSP_DEPTH),
      .DAT_DEPTH      (DAT_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_op      (l1_req_op),
      .l1_req_laddr   (l1_req_laddr),
      .l1_req_id      (l1_req_id),
      .l1_req_data    (l1_req_data),
      .l1_req_poison  (l1_req_poison),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_id      (l1_rsp_id),
      .l1_rsp_op      (l1_rsp_op),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_install (l1_rsp_install),
      .l1_rsp_err     (l1_rsp_err),
      .l1_rsp_poison  (l1_rsp_poison),
      .l1_snp_valid   (l1_snp_valid),
      .l1_snp_ready   (l1_snp_ready),
      .l1_snp_op      (l1_snp_op),
      .l1_snp_laddr   (l1_snp_laddr),
      .l1_sna_valid   (l1_sna_valid),
      .l1_sna_had     (l1_sna_had),
      .l1_sna_data    (l1_sna_data),
      .l1_sna_poison  (l1_sna_poison),
      .mtu_proto_err  (mtu_proto_err),
      .mtu_quiesce    (mtu_quiesce),
      .mtu_quiet      (mtu_quiet),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (lnk_rdy_i),
      .lnk_req_valid  (lnk_req_valid),
      .lnk_req_flit   (lnk_req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (lnk_rspo_crd),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (lnk_dato_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (lnk_fwd_crd),
      .lnk_rspi_valid (lnk_rspi_valid),
      .lnk_rspi_flit  (lnk_rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (lnk_dati_valid),
      .lnk_dati_flit  (lnk_dati_flit),
      .lnk_dati_crd   (lnk_dati_crd)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  longint now = 0;

  task automatic fail(input string msg);
    errors++;
    $display("%0t ERROR: %s", $time, msg);
  endtask

  // named events and races, each must be seen at least once
  localparam EV_INV_REQS = 0;
  localparam EV_INV_UPG = 1;
  localparam EV_PARTIAL = 2;
  localparam EV_FWD_WB = 3;
  localparam EV_FWD_EARLY = 4;
  localparam EV_NOTOWNER = 5;
  localparam EV_RSPERR = 6;
  localparam EV_STALE_PUTM = 7;
  localparam EV_DOWNGRADE = 8;
  localparam EV_HOLD_RACE = 9;
  localparam EV_POIS_FILL = 10;
  localparam EV_POIS_PUT = 11;
  localparam EV_POIS_FWD = 12;
  localparam EV_POIS_COPY = 13;
  localparam EV_WB_BACK = 14;
  localparam EV_WB_GIVEN = 15;
  localparam EV_DROP_KIND = 16;
  localparam EV_DROP_ROUTE = 17;
  localparam EV_QUIESCE_RESET = 18;
  localparam EV_QUIESCE_RESUME = 19;
  localparam EV_QUIESCE_PHASE_A = 20;
  localparam EV_N = 21;
  int events[EV_N];
  string ev_name[EV_N] = '{
      "Inv during ReqS",
      "Inv during upgrade",
      "partial take refused",
      "forward crossing writeback",
      "forward before RspO",
      "RvkO not owned",
      "RspErr",
      "snoop with PutM waiting",
      "forwarded ReqS downgrade",
      "response as forward parks",
      "poisoned fill",
      "poisoned PutM",
      "poisoned snoop answer",
      "poisoned writeback copy answer",
      "refused PutM returned",
      "refused PutM after a take",
      "wrong-kind DAT dropped",
      "misrouted RSP dropped",
      "quiesce and reset alone",
      "quiesce and resume",
      "PutM and forwards in phase A"
  };

  function automatic [TU_LADDR_W-1:0] line_addr(input int i);
    line_addr = TU_LADDR_W'(64'h2400 + i * 64'h1_0137);
  endfunction

  function automatic int line_of(input logic [TU_LADDR_W-1:0] a);
    line_of = -1;
    for (int i = 0; i < NL; i++) if (line_addr(i) == a) line_of = i;
  endfunction

  function automatic [3:0] home_of(input int i);
    home_of = shn_home_slice(MSG_LADDR_W'(line_addr(i)));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // truth holds the newest value of every word. mem is the home copy, own
  // and sharer the home view of the client under test.

  logic [31:0] truth[NL][W];
  logic [31:0] mem[NL][W];
  logic [W-1:0] own[NL];
  bit sharer[NL];

  // poison per granule, kept beside truth and mem
  logic [G-1:0] truth_pois[NL];
  logic [G-1:0] mem_pois[NL];
  int poison_pct = 10;

  // home line state
  localparam H_IDLE = 0;
  localparam H_INV = 1;
  localparam H_FWD = 2;
  localparam H_PAY = 3;
  localparam A_WRITE = 0;
  localparam A_RELEASE = 1;
  localparam A_RETRY = 2;
  int hs[NL];
  int after_inv[NL];

  // client request being served per line
  bit pv[NL];
  bit pstarted[NL];
  bit pcrossed[NL];
  bit l1_took[NL];
  bit allow_noinst[NL];
  logic [2:0] pop[NL];
  logic [7:0] ptxn[NL];
  logic [W-1:0] pmask[NL];

  // forward in flight per line
  logic [2:0] fop[NL];
  logic [W-1:0] fmask[NL];
  bit fearly[NL];
  bit fexpect_no[NL];
  bit fcross[NL];
  logic [W-1:0] fgot[NL];
  logic [31:0] fdata[NL][W];
  logic [G-1:0] fpois[NL];
  bit fkeeps[NL];

  // payload in flight per line
  logic [W-1:0] paygot[NL];
  logic [31:0] paydata[NL][W];
  logic [G-1:0] paypois[NL];

  // expectations on the L1 side
  logic [31:0] exp_rsp[NL][W];
  logic [G-1:0] exp_pois[NL];
  bit exp_noinst[NL];
  bit l1_got_rsp[NL];

  // held home-to-client DAT flits, released by time or by an InvAck
  typedef struct {
    int line;
    longint release_at;
    logic [DAT_W-1:0] flit;
  } held_t;
  held_t held[$];

  // ---------------------------------------------------------------------------
  // Scenario controls, written by the sequence below
  // ---------------------------------------------------------------------------

  bit random_l1 = 0;
  bit random_home = 0;
  int race_pct = 0;
  bit force_inv_reqs = 0;
  bit force_inv_upg = 0;
  bit force_fwd_early = 0;
  bit force_wb_cross = 0;
  bit force_err = 0;
  logic [2:0] force_fwd_op = FWD_RVKO;
  logic [2:0] force_fwd_op_list[5] = '{FWD_RVKO, FWD_REQV, FWD_REQO, FWD_REQODATA, FWD_REQS};
  bit l1_force = 0;
  logic [1:0] l1_force_op;
  int l1_force_line;
  int l1_force_writes = 0;
  bit ph_force = 0;
  logic [2:0] ph_force_op;
  int ph_force_line;
  logic [W-1:0] ph_force_mask;
  bit ph_force_notowner = 0;
  int lrsp_cnt[NL];
  int ph_done_cnt[NL];
  bit hold_reset_models = 0;
  logic [NL-1:0] hold_wb_lines = '0;
  logic [NL-1:0] burst_lines = '0;
  logic [2:0] burst_op = FWD_RVKO;
  logic [W-1:0] burst_mask;
  int cross_line = -1;
  logic [2:0] cross_ops[$];
  bit l1_force_over = 0;
  bit expect_proto = 0;
  bit force_wb_err = 0;
  bit wb_err_after_cross = 0;
  int wb_err_seen = 0;
  int snoops_seen = 0;
  bit put_over[NL];
  bit force_wrong_kind = 0;
  bit force_misroute = 0;
  int rsp_delay = 0;
  int fwd_open = 0;
  int quiesce_phase = 0;
  int quiesce_count = 0;
  bit quiet_seen = 0;
  bit quiesce_q = 0;
  int fwd_crd_phase_a = 0;
  logic [L1_ID_W-1:0] put_id[NL];

  // ---------------------------------------------------------------------------
  // Flit builders
  // ---------------------------------------------------------------------------

  function automatic [FWD_W-1:0] mk_fwd(input logic [2:0] op, input int i, input logic [W-1:0] mask,
                                        input logic [5:0] trk);
    logic [FWD_W-1:0] f = '0;
    f[FWD_OP_LSB+:3] = op;
    f[FWD_DST_LSB+:5] = 5'(CLIENT_ID);
    f[FWD_SLICE_LSB+:4] = home_of(i);
    f[FWD_LADDR_LSB+:MSG_LADDR_W] = MSG_LADDR_W'(line_addr(i));
    f[FWD_WMASK_LSB+:32] = 32'(mask);
    f[FWD_TRK_LSB+:6] = trk;
    return f;
  endfunction

  function automatic [RSP_W-1:0] mk_rsp(input logic [3:0] op, input int i, input logic [7:0] txn,
                                        input logic [5:0] trk, input logic [3:0] err);
    logic [RSP_W-1:0] r = '0;
    r[RSP_OP_LSB+:4] = op;
    r[RSP_CLIENT_LSB+:5] = 5'(CLIENT_ID);
    r[RSP_SLICE_LSB+:4] = home_of(i);
    r[RSP_TXN_LSB+:8] = txn;
    r[RSP_TRK_LSB+:6] = trk;
    r[RSP_ERR_LSB+:4] = err;
    return r;
  endfunction

  function automatic [DAT_W-1:0] mk_dat(input logic [2:0] op, input int i, input logic [7:0] txn,
                                        input int chunk, input bit last);
    logic [DAT_W-1:0] d = '0;
    d[DAT_OP_LSB+:3] = op;
    d[DAT_CLIENT_LSB+:5] = 5'(CLIENT_ID);
    d[DAT_SLICE_LSB+:4] = home_of(i);
    d[DAT_TXN_LSB+:8] = txn;
    d[DAT_CHUNK_LSB+:2] = 2'(chunk);
    d[DAT_WVAL_LSB+:8] = 8'hFF;
    d[DAT_BE_LSB+:32] = 32'hFFFF_FFFF;
    d[DAT_LAST_LSB] = last;
    d[DAT_POISON_LSB+:4] = mem_pois[i][chunk*4+:4];
    for (int k = 0; k < 8; k++) d[DAT_DATA_LSB+32*k+:32] = mem[i][chunk*8+k];
    return d;
  endfunction

  function automatic logic [W-1:0] rand_subset(input logic [W-1:0] m, input bit partial);
    logic [W-1:0] r;
    for (int tries = 0; tries < 16; tries++) begin
      r = m & W'({$urandom, $urandom, $urandom, $urandom});
      if (r != 0 && (!partial || r != m)) return r;
    end
    for (int k = 0; k < W; k++) if (m[k]) return W'(1) << k;
    return m;
  endfunction

  function automatic logic [G-1:0] gran_of(input logic [W-1:0] m);
    for (int g = 0; g < G; g++) gran_of[g] = m[2*g] || m[2*g+1];
  endfunction

  // ---------------------------------------------------------------------------
  // Link toward the DUT, home side
  // ---------------------------------------------------------------------------

  logic [FWD_W-1:0] fwd_q[$];
  logic [RSP_W-1:0] rsp_q[$];
  logic [DAT_W-1:0] dat_q[$];
  int tu_crd_fwd;
  int tu_crd_rsp;
  int tu_crd_dat;
  int home_out_gen;
  int home_out_wb;
  int home_out_rsp;
  int home_out_dat;
  int home_owe_gen;
  int home_owe_wb;
  int home_owe_rsp;
  int home_owe_dat;
  bit link_up_q;
  logic [REQ_W-1:0] arrivals[$];
  int stall_pct = 20;

  // ---------------------------------------------------------------------------
  // L1 model
  // ---------------------------------------------------------------------------

  localparam ST_I = 0;
  localparam ST_S = 1;
  localparam ST_M = 2;
  int st[NL];
  logic [31:0] l1d[NL][W];
  logic [G-1:0] l1p[NL];
  int lpend[NL];
  logic [L1_ID_W-1:0] lid[NL];
  logic [3:0] lseq[NL];
  bit lreq_v;
  logic [1:0] lreq_op;
  int lreq_line;
  int snp_cnt;
  bit snp_busy;
  int snp_line;
  bit snp_had;
  logic [TU_LINE_W-1:0] snp_data;
  logic [G-1:0] snp_pois;

  function automatic logic [TU_LINE_W-1:0] l1_line(input int i);
    logic [TU_LINE_W-1:0] v;
    for (int k = 0; k < W; k++) v[32*k+:32] = l1d[i][k];
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Model reset
  // ---------------------------------------------------------------------------
  // A reset of the unit under test resets its L1 and its link peer too. Owned
  // data the L1 held is lost, so the reference falls back to the home copy.

  task automatic reset_models();
    for (int i = 0; i < NL; i++) begin
      for (int k = 0; k < W; k++) truth[i][k] = mem[i][k];
      truth_pois[i] = mem_pois[i];
      own[i] = '0;
      sharer[i] = 0;
      hs[i] = H_IDLE;
      pv[i] = 0;
      pstarted[i] = 0;
      fearly[i] = 0;
      fexpect_no[i] = 0;
      allow_noinst[i] = 0;
      pcrossed[i] = 0;
      l1_took[i] = 0;
      fcross[i] = 0;
      exp_noinst[i] = 0;
      l1_got_rsp[i] = 0;
      st[i] = ST_I;
      lpend[i] = 0;
    end
    held.delete();
    fwd_q.delete();
    rsp_q.delete();
    dat_q.delete();
    arrivals.delete();
    tu_crd_fwd = 0;
    tu_crd_rsp = 0;
    tu_crd_dat = 0;
    home_out_gen = 0;
    home_out_wb = 0;
    home_out_rsp = 0;
    home_out_dat = 0;
    home_owe_gen = 0;
    home_owe_wb = 0;
    home_owe_rsp = 0;
    home_owe_dat = 0;
    link_up_q = 0;
    lreq_v = 0;
    snp_busy = 0;
    snp_cnt = 0;
    fwd_open = 0;
    quiesce_phase = 0;
    quiet_seen = 0;
    quiesce_q = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Home actions
  // ---------------------------------------------------------------------------

  task automatic phantom_write(input int i, input logic [W-1:0] mask);
    logic [G-1:0] touched;
    if (st[i] != ST_I)
      fail($sformatf("line %0d: another client writes while the L1 holds state %0d", i, st[i]));
    for (int k = 0; k < W; k++)
      if (mask[k]) begin
        mem[i][k]   = $urandom;
        truth[i][k] = mem[i][k];
      end
    touched = gran_of(mask);
    for (int g = 0; g < G; g++) if (touched[g]) mem_pois[i][g] = ($urandom_range(99) < poison_pct);
    truth_pois[i] = mem_pois[i];
  endtask

  task automatic send_line(input int i, input logic [2:0] op, input logic [7:0] txn, input bit hold,
                           input longint release_at);
    for (int c = 0; c < C; c++) begin
      held_t h;
      h.line = i;
      h.release_at = release_at;
      h.flit = mk_dat(op, i, txn, c, c == C - 1);
      if (hold) held.push_back(h);
      else dat_q.push_back(h.flit);
    end
    for (int k = 0; k < W; k++) exp_rsp[i][k] = mem[i][k];
    exp_pois[i] = mem_pois[i];
  endtask

  task automatic start_fwd(input int i, input logic [2:0] op, input logic [W-1:0] mask,
                           input bit early, input bit expect_no);
    fop[i] = op;
    fmask[i] = mask;
    fearly[i] = early;
    fexpect_no[i] = expect_no;
    fgot[i] = '0;
    fpois[i] = '0;
    hs[i] = H_FWD;
    fwd_q.push_back(mk_fwd(op, i, mask, 6'(i)));
    if (op == FWD_REQS) events[EV_DOWNGRADE] += (st[i] == ST_M);
    if (lreq_v && lreq_line == i && lreq_op == MTU_OP_PUTM && st[i] == ST_M)
      events[EV_STALE_PUTM]++;
  endtask

  task automatic start_inv(input int i, input int action);
    hs[i] = H_INV;
    after_inv[i] = action;
    fwd_q.push_back(mk_fwd(FWD_INV, i, ALL, 6'(i)));
  endtask

  function automatic bit race();
    return ($urandom_range(99) < race_pct);
  endfunction

  task automatic serve_request(input int i);
    pstarted[i] = 1;
    if (pop[i] != REQ_WB && own[i] != 0) fail($sformatf("line %0d: request names owned words", i));
    if (force_err && pop[i] == REQ_S) begin
      rsp_q.push_back(mk_rsp(RSP_ERR, i, ptxn[i], 6'd0, ERR_ZERO_MASK));
      events[EV_RSPERR]++;
      pv[i] = 0;
      return;
    end
    case (pop[i])
      REQ_S: begin
        sharer[i] = 1;
        if (force_wrong_kind || force_misroute) begin
          // an RspO+data for the ReqS, or a RspErr for it routed to another
          // unit, comes ahead of the RspS
          if (force_wrong_kind) begin
            for (int c = 0; c < C; c++) begin
              logic [DAT_W-1:0] d = mk_dat(DAT_RSPODATA, i, ptxn[i], c, c == C - 1);
              d[DAT_DATA_LSB+:256] = ~d[DAT_DATA_LSB+:256];
              dat_q.push_back(d);
            end
          end else begin
            logic [RSP_W-1:0] r = mk_rsp(RSP_ERR, i, ptxn[i], 6'd0, ERR_PROTOCOL);
            r[RSP_CLIENT_LSB+:5] = 5'(CLIENT_ID + 1);
            rsp_q.push_back(r);
          end
          send_line(i, DAT_RSPS, ptxn[i], 1, now + 80);
        end else if (force_inv_reqs || race()) begin
          send_line(i, DAT_RSPS, ptxn[i], 1, 64'h7fff_ffff_ffff_ffff);
          exp_noinst[i] = 1;
          events[EV_INV_REQS]++;
          start_inv(i, A_RELEASE);
        end else begin
          send_line(i, DAT_RSPS, ptxn[i], rsp_delay > 0, now + rsp_delay);
        end
        pv[i] = 0;
      end
      REQ_ODATA: begin
        if (sharer[i] && (force_inv_upg || race())) begin
          events[EV_INV_UPG]++;
          start_inv(i, A_RETRY);
          pstarted[i] = 0;
          return;
        end
        sharer[i] = 0;
        own[i] = ALL;
        if (force_fwd_early || race()) begin
          logic [2:0] op;
          op = force_fwd_early ? force_fwd_op : 3'($urandom_range(4));
          send_line(i, DAT_RSPODATA, ptxn[i], 1, now + (force_fwd_early ? 30 : $urandom_range(12)));
          events[EV_FWD_EARLY]++;
          l1_got_rsp[i] = 0;
          start_fwd(i, op, (op == FWD_REQV) ? rand_subset(ALL, 0) : ALL, 1, 0);
        end else begin
          send_line(i, DAT_RSPODATA, ptxn[i], 0, 0);
        end
        pv[i] = 0;
      end
      REQ_WB: begin
        if (force_wb_err && (!wb_err_after_cross || pcrossed[i])) begin
          rsp_q.push_back(mk_rsp(RSP_ERR, i, ptxn[i], 6'd0, ERR_TAG_PAR));
          events[EV_RSPERR]++;
          pv[i] = 0;
          return;
        end
        if (pmask[i] != ALL)
          fail($sformatf("line %0d: ReqWB mask %h is not the whole line", i, pmask[i]));
        if ((own[i] & pmask[i]) != 0 && cross_line == i && cross_ops.size() > 0) begin
          logic [2:0] op;
          pcrossed[i] = 1;
          op = cross_ops.pop_front();
          events[EV_FWD_WB]++;
          pstarted[i] = 0;
          start_fwd(i, op, (op == FWD_REQV) ? rand_subset(own[i] & pmask[i], 0) : own[i] & pmask[i],
                    0, 0);
          fcross[i] = 1;
          return;
        end
        if ((own[i] & pmask[i]) != 0 && !pcrossed[i] && (force_wb_cross || race())) begin
          logic [2:0] op;
          pcrossed[i] = 1;
          op = force_wb_cross ? force_fwd_op : 3'($urandom_range(4));
          events[EV_FWD_WB]++;
          pstarted[i] = 0;
          start_fwd(i, op, (op == FWD_REQV) ? rand_subset(own[i] & pmask[i], 0) : own[i] & pmask[i],
                    0, 0);
          fcross[i] = 1;
          return;
        end
        hs[i] = H_PAY;
        paygot[i] = '0;
        paypois[i] = '0;
        rsp_q.push_back(mk_rsp(RSP_PULL, i, ptxn[i], 6'(16 + i), ERR_NONE));
      end
      default: fail($sformatf("line %0d: unexpected request op %0d", i, pop[i]));
    endcase
  endtask

  task automatic finish_fwd(input int i, input bit no, input bit ack);
    if (fearly[i] && !l1_got_rsp[i])
      fail($sformatf("line %0d: forward answered before its RspO+data reached the L1", i));
    if (no) begin
      if (!fexpect_no[i]) fail($sformatf("line %0d: NotOwner for owned words", i));
      else events[EV_NOTOWNER]++;
    end else if (fexpect_no[i]) begin
      fail($sformatf("line %0d: answer other than NotOwner for unowned words", i));
    end else if (ack != (fop[i] == FWD_REQO)) begin
      fail($sformatf("line %0d: forward op %0d answered with the wrong message", i, fop[i]));
    end else begin
      for (int k = 0; k < W; k++)
      if (fmask[i][k] && !ack) begin
        if (fdata[i][k] !== truth[i][k])
          fail($sformatf(
               "line %0d word %0d: forward data %h, expected %h", i, k, fdata[i][k], truth[i][k]));
        mem[i][k] = fdata[i][k];
      end
      if (!ack) begin
        logic [G-1:0] named = gran_of(fmask[i]);
        if ((fpois[i] & named) != (truth_pois[i] & named))
          fail(
              $sformatf(
              "line %0d: forward poison %h, expected %h", i, fpois[i] & named, truth_pois[i] & named
              ));
        mem_pois[i] = (mem_pois[i] & ~named) | (fpois[i] & named);
        if ((fpois[i] & named) != 0) events[fcross[i]?EV_POIS_COPY : EV_POIS_FWD]++;
      end
      case (fop[i])
        FWD_REQV: ;
        FWD_REQS: begin
          own[i] = '0;
          sharer[i] = fkeeps[i];
        end
        FWD_REQO, FWD_REQODATA: begin
          own[i] &= ~fmask[i];
          phantom_write(i, fmask[i]);
        end
        default:  own[i] &= ~fmask[i];
      endcase
      if (l1_took[i] && own[i] != 0)
        fail($sformatf("line %0d: words %h still owned after a take", i, own[i]));
      l1_took[i] = 0;
    end
    fearly[i] = 0;
    fexpect_no[i] = 0;
    hs[i] = H_IDLE;
    ph_done_cnt[i]++;
    if (fcross[i]) fcross[i] = 0;
  endtask

  task automatic home_random(input int i);
    logic [2:0] op;
    if (hs[i] != H_IDLE || pv[i]) return;
    if (own[i] != 0) begin
      op = 3'($urandom_range(4));
      start_fwd(i, op, (op == FWD_REQV) ? rand_subset(own[i], 1'($urandom_range(1))) : own[i], 0,
                0);
    end else if (sharer[i]) begin
      start_inv(i, A_WRITE);
    end else if (st[i] == ST_I && !(lreq_v && lreq_line == i) && !(snp_busy && snp_line == i)) begin
      phantom_write(i, rand_subset(ALL, 0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Receive from the DUT
  // ---------------------------------------------------------------------------

  task automatic recv_rsp(input logic [RSP_W-1:0] r);
    logic [3:0] op = r[RSP_OP_LSB+:4];
    int i = int'(r[RSP_TRK_LSB+:6]);
    if (r[RSP_CLIENT_LSB+:5] != 5'(CLIENT_ID)) fail("answer with wrong client");
    if (i >= NL) begin
      fail($sformatf("answer names unknown tracker %0d", i));
      return;
    end
    if (r[RSP_SLICE_LSB+:4] != home_of(i)) fail("answer with wrong slice");
    case (op)
      RSP_INVACK: begin
        if (hs[i] != H_INV) begin
          fail($sformatf("line %0d: unexpected InvAck", i));
          return;
        end
        if (r[RSP_WMASK_LSB+:32] != 32'd0) fail("InvAck with a non-zero wmask");
        sharer[i] = 0;
        hs[i] = H_IDLE;
        ph_done_cnt[i]++;
        case (after_inv[i])
          A_RELEASE: begin
            phantom_write(i, rand_subset(ALL, 0));
            foreach (held[h]) if (held[h].line == i) held[h].release_at = now;
          end
          A_RETRY: phantom_write(i, rand_subset(ALL, 0));
          default: phantom_write(i, rand_subset(ALL, 0));
        endcase
      end
      RSP_FWDACK, RSP_NOTOWNER: begin
        if (hs[i] != H_FWD) begin
          fail($sformatf("line %0d: unexpected forward answer", i));
          return;
        end
        if (r[RSP_WMASK_LSB+:32] != 32'(fmask[i])) fail("answer mask differs from the forward");
        finish_fwd(i, op == RSP_NOTOWNER, op == RSP_FWDACK);
      end
      default: fail($sformatf("unexpected RSP op %0d from the client", op));
    endcase
  endtask

  task automatic recv_dat(input logic [DAT_W-1:0] d);
    logic [2:0] op = d[DAT_OP_LSB+:3];
    int trk = int'(d[DAT_TRK_LSB+:6]);
    int c = int'(d[DAT_CHUNK_LSB+:2]);
    logic [7:0] wval = d[DAT_WVAL_LSB+:8];
    int i;
    logic [W-1:0] m;
    logic [G-1:0] carried;
    if (d[DAT_CLIENT_LSB+:5] != 5'(CLIENT_ID)) fail("DAT with wrong client");
    if (c >= C) fail("DAT chunk out of range");
    if (op == DAT_FWDDATA) begin
      i = trk;
      if (i >= NL || hs[i] != H_FWD) begin
        fail($sformatf("unexpected forward data, tracker %0d", trk));
        return;
      end
      m = fmask[i];
    end else if (op == DAT_PAYLOAD) begin
      i = trk - 16;
      if (i < 0 || i >= NL || hs[i] != H_PAY) begin
        fail($sformatf("unexpected payload, tracker %0d", trk));
        return;
      end
      m = pmask[i];
      if (d[DAT_TXN_LSB+:8] != ptxn[i]) fail("payload txn differs from the request");
    end else begin
      fail($sformatf("unexpected DAT op %0d from the client", op));
      return;
    end
    if (d[DAT_SLICE_LSB+:4] != home_of(i)) fail("DAT with wrong slice");
    if (wval != m[c*8+:8])
      fail($sformatf("line %0d chunk %0d: word valid %h, expected %h", i, c, wval, m[c*8+:8]));
    for (int b = 0; b < 32; b++)
      if (d[DAT_BE_LSB+b] != wval[b/4]) fail("byte enables differ from word valid");
    for (int k = 0; k < 8; k++) begin
      if (op == DAT_FWDDATA) fdata[i][c*8+k] = d[DAT_DATA_LSB+32*k+:32];
      else paydata[i][c*8+k] = d[DAT_DATA_LSB+32*k+:32];
    end
    carried = gran_of(W'(wval) << (c * 8));
    if ((d[DAT_POISON_LSB+:4] & ~carried[c*4+:4]) != 0) fail("poison set on a granule not carried");
    if (op == DAT_FWDDATA) fpois[i][c*4+:4] = d[DAT_POISON_LSB+:4];
    else paypois[i][c*4+:4] = d[DAT_POISON_LSB+:4];
    if (op == DAT_FWDDATA) begin
      if (fgot[i][c*8+:8] != 0) fail("chunk sent twice");
      fgot[i][c*8+:8] = wval;
      fkeeps[i] = d[DAT_KEEPS_LSB];
      if (d[DAT_KEEPS_LSB] && fop[i] != FWD_REQS) fail("keep-shared on a forward other than ReqS");
      if (d[DAT_LAST_LSB] != (fgot[i] == fmask[i])) fail("forward data last flag misplaced");
      if (d[DAT_LAST_LSB]) finish_fwd(i, 0, 0);
    end else begin
      if (paygot[i][c*8+:8] != 0) fail("payload chunk sent twice");
      paygot[i][c*8+:8] = wval;
      if (d[DAT_LAST_LSB] != (paygot[i] == pmask[i])) fail("payload last flag misplaced");
      if (d[DAT_LAST_LSB]) begin
        for (int k = 0; k < W; k++)
        if (pmask[i][k] && own[i][k]) begin
          if (paydata[i][k] !== truth[i][k])
            fail($sformatf(
                 "line %0d word %0d: writeback %h, expected %h", i, k, paydata[i][k], truth[i][k]));
          mem[i][k] = paydata[i][k];
        end
        if (own[i] == ALL) begin
          if (paypois[i] != truth_pois[i])
            fail($sformatf(
                 "line %0d: writeback poison %h, expected %h", i, paypois[i], truth_pois[i]));
          mem_pois[i] = paypois[i];
          if (paypois[i] != 0) events[EV_POIS_PUT]++;
        end
        own[i] &= ~pmask[i];
        rsp_q.push_back(mk_rsp(RSP_RSPWB, i, ptxn[i], 6'd0, ERR_NONE));
        hs[i] = H_IDLE;
        pv[i] = 0;
      end
    end
  endtask

  task automatic recv_req(input logic [REQ_W-1:0] q);
    logic [2:0] op = q[REQ_OP_LSB+:3];
    int i = line_of(q[REQ_LADDR_LSB+:TU_LADDR_W]);
    logic [W-1:0] m = q[REQ_WMASK_LSB+:W];
    if (q[REQ_SRC_LSB+:5] != 5'(CLIENT_ID)) fail("request with wrong source");
    if (i < 0) begin
      fail("request for an unknown line");
      return;
    end
    if (q[REQ_LADDR_LSB+TU_LADDR_W+:MSG_LADDR_W-TU_LADDR_W] != 0)
      fail("request address high bits set");
    if (pv[i]) fail($sformatf("line %0d: second request while one is outstanding", i));
    if (op == REQ_WB) begin
      if (m == 0) fail("ReqWB with an empty mask");
      if (q[REQ_GRAN_LSB] != (m == ALL)) fail("ReqWB granularity does not match its mask");
    end else begin
      if (op != REQ_S && op != REQ_ODATA) fail($sformatf("request op %0d from a MESI unit", op));
      if (q[REQ_GRAN_LSB] != GRAN_LINE || m != ALL) fail("MESI request not whole-line");
    end
    pv[i] = 1;
    pstarted[i] = 0;
    pcrossed[i] = 0;
    pop[i] = op;
    ptxn[i] = q[REQ_TXN_LSB+:8];
    pmask[i] = m;
  endtask

  // ---------------------------------------------------------------------------
  // L1 side
  // ---------------------------------------------------------------------------

  task automatic l1_response();
    int i = int'(l1_rsp_id[3:0]);
    if (i >= NL || lpend[i] == 0 || (l1_rsp_id != lid[i] && !(put_over[i] && l1_rsp_id == put_id[i]))) begin
      fail($sformatf("L1 response with unknown id %h", l1_rsp_id));
      return;
    end
    if (put_over[i] && l1_rsp_id == put_id[i]) begin
      if (l1_rsp_op != MTU_RSP_PUT || l1_rsp_err)
        fail($sformatf("line %0d: PutM answered with op %0d", i, l1_rsp_op));
      put_over[i] = 0;
      lpend[i] = 0;
      return;
    end
    lrsp_cnt[i]++;
    if (l1_rsp_err) begin
      if (!force_err) fail($sformatf("line %0d: unexpected error response", i));
      if (force_wb_err) begin
        if (lpend[i] != MTU_OP_PUTM + 1 || l1_rsp_op != MTU_RSP_PUT)
          fail("writeback refusal answered with the wrong op");
        wb_err_seen++;
        // the line comes back while the home still records the L1 as owner
        if (l1_rsp_install != (own[i] != 0))
          fail($sformatf(
               "line %0d: refused PutM install %0d with owned words %h", i, l1_rsp_install, own[i]
               ));
        if (l1_rsp_install) begin
          for (int k = 0; k < W; k++)
          if (l1_rsp_data[32*k+:32] !== truth[i][k])
            fail($sformatf("line %0d word %0d: returned line differs", i, k));
          if (l1_rsp_poison != truth_pois[i])
            fail($sformatf(
                 "line %0d: returned poison %h, expected %h", i, l1_rsp_poison, truth_pois[i]));
          st[i] = ST_M;
          for (int k = 0; k < W; k++) l1d[i][k] = l1_rsp_data[32*k+:32];
          l1p[i] = l1_rsp_poison;
          events[EV_WB_BACK]++;
        end else begin
          events[EV_WB_GIVEN]++;
        end
      end else if (l1_rsp_install) begin
        fail("install on an error response");
      end
      lpend[i] = 0;
      return;
    end
    if (lpend[i] - 1 != MTU_OP_PUTM && l1_rsp_poison != exp_pois[i])
      fail($sformatf("line %0d: response poison %h, expected %h", i, l1_rsp_poison, exp_pois[i]));
    if (l1_rsp_poison != 0) events[EV_POIS_FILL]++;
    case (lpend[i] - 1)
      MTU_OP_GETS: begin
        if (l1_rsp_op != MTU_RSP_S) fail("GetS answered with the wrong op");
        for (int k = 0; k < W; k++)
        if (l1_rsp_data[32*k+:32] !== exp_rsp[i][k])
          fail($sformatf("line %0d word %0d: RspS data differs", i, k));
        if (exp_noinst[i] && l1_rsp_install)
          fail($sformatf("line %0d: installed after an Inv crossed the ReqS", i));
        if (!exp_noinst[i] && !allow_noinst[i] && !l1_rsp_install)
          fail($sformatf("line %0d: not installed without an Inv", i));
        exp_noinst[i]   = 0;
        allow_noinst[i] = 0;
        if (l1_rsp_install) begin
          st[i] = ST_S;
          for (int k = 0; k < W; k++) l1d[i][k] = l1_rsp_data[32*k+:32];
          l1p[i] = l1_rsp_poison;
        end
      end
      MTU_OP_GETM, MTU_OP_UPGRADE: begin
        if (l1_rsp_op != MTU_RSP_M || !l1_rsp_install) fail("GetM answered without an M install");
        for (int k = 0; k < W; k++)
        if (l1_rsp_data[32*k+:32] !== exp_rsp[i][k])
          fail($sformatf("line %0d word %0d: RspO+data differs", i, k));
        st[i] = ST_M;
        for (int k = 0; k < W; k++) l1d[i][k] = l1_rsp_data[32*k+:32];
        l1p[i] = l1_rsp_poison;
        l1_got_rsp[i] = 1;
      end
      default: begin
        if (l1_rsp_op != MTU_RSP_PUT) fail("PutM answered with the wrong op");
        if (l1_rsp_poison != 0 || l1_rsp_install) fail("PutM answered with poison or install");
      end
    endcase
    lpend[i] = 0;
  endtask

  task automatic l1_snoop();
    int i = line_of(l1_snp_laddr);
    if (i < 0) begin
      fail("snoop for an unknown line");
      return;
    end
    snp_busy = 1;
    snoops_seen++;
    snp_cnt  = $urandom_range(3, 1);
    snp_line = i;
    snp_data = l1_line(i);
    snp_pois = l1p[i];
    snp_had  = 0;
    case (l1_snp_op)
      MTU_SNP_INV: begin
        if (st[i] == ST_M) fail($sformatf("line %0d: Inv snoop on an M line", i));
        snp_had = (st[i] == ST_S);
        if (st[i] == ST_S) st[i] = ST_I;
      end
      MTU_SNP_READ: snp_had = (st[i] == ST_M);
      MTU_SNP_DOWN: begin
        snp_had = (st[i] == ST_M);
        if (st[i] == ST_M) st[i] = ST_S;
      end
      default: begin
        snp_had = (st[i] == ST_M);
        l1_took[i] = snp_had;
        st[i] = ST_I;
      end
    endcase
  endtask

  task automatic l1_issue(input int i, input logic [1:0] op);
    lreq_v = 1;
    lreq_op = op;
    lreq_line = i;
    lseq[i] = lseq[i] + 1;
    lid[i] = {lseq[i], 4'(i)};
    l1_req_op <= op;
    l1_req_laddr <= line_addr(i);
    l1_req_id <= {lseq[i], 4'(i)};
    l1_req_data <= l1_line(i);
    l1_req_poison <= l1p[i];
  endtask

  task automatic l1_write(input int i);
    int k = $urandom_range(W - 1);
    l1d[i][k]   = $urandom;
    truth[i][k] = l1d[i][k];
  endtask

  // an L1 writes only where no forward or writeback is in flight, so every
  // forward answer can be checked against the newest value
  function automatic bit l1_may_write(input int i);
    return st[i] == ST_M && hs[i] == H_IDLE && !pv[i] && !(lreq_v && lreq_line == i) && !(snp_busy && snp_line == i);
  endfunction

  task automatic l1_random();
    int i = $urandom_range(NL - 1);
    if (lreq_v || lpend[i] != 0) return;
    case (st[i])
      ST_I: l1_issue(i, $urandom_range(1) ? MTU_OP_GETM : MTU_OP_GETS);
      ST_S:
      case ($urandom_range(
          3
      ))
        0: st[i] = ST_I;
        1, 2: l1_issue(i, MTU_OP_UPGRADE);
        default: ;
      endcase
      default:
      case ($urandom_range(
          3
      ))
        0: l1_issue(i, MTU_OP_PUTM);
        default: if (l1_may_write(i)) l1_write(i);
      endcase
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  bit up;
  logic [REQ_W-1:0] arrival;
  int li;

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      if (!hold_reset_models) reset_models();
      l1_req_valid <= 1'b0;
      l1_snp_ready <= 1'b0;
      l1_sna_valid <= 1'b0;
      lnk_req_crd_gen <= 1'b0;
      lnk_req_crd_wb <= 1'b0;
      lnk_rspo_crd <= 1'b0;
      lnk_dato_crd <= 1'b0;
      lnk_fwd_valid <= 1'b0;
      lnk_rspi_valid <= 1'b0;
      lnk_dati_valid <= 1'b0;
      if (lnk_rdy_o || lnk_req_valid || lnk_rspo_valid || lnk_dato_valid || l1_rsp_valid || l1_snp_valid || l1_req_ready)
        fail("unit active in reset");
    end else begin
      up = lnk_rdy_o && lnk_rdy_i;

      // L1 side, sampled at this edge
      if (l1_rsp_valid) l1_response();
      if (l1_snp_valid && l1_snp_ready) l1_snoop();
      if (l1_req_valid && l1_req_ready) begin
        if (put_over[lreq_line])
          fail($sformatf("line %0d: request taken before RspWB of its PutM", lreq_line));
        lreq_v = 0;
        lpend[lreq_line] = lreq_op + 1;
        if (lreq_op == MTU_OP_UPGRADE || lreq_op == MTU_OP_PUTM) st[lreq_line] = ST_I;
      end

      // link from the DUT, where a flit taken in the cycle the level fell
      // still arrives one cycle later
      if (!up && !link_up_q && (lnk_req_valid || lnk_rspo_valid || lnk_dato_valid))
        fail("flit sent while the link is down");
      if (!lnk_rdy_o && (lnk_fwd_crd || lnk_rspi_crd || lnk_dati_crd))
        fail("credit returned while lnk_rdy_o is low");
      if (lnk_rspo_valid && lnk_rspo_flit[RSP_OP_LSB+:4] >= RSP_FWDACK && lnk_rspo_flit[RSP_OP_LSB+:4] <= RSP_NOTOWNER)
        fwd_open--;
      if (lnk_dato_valid && lnk_dato_flit[DAT_OP_LSB+:3] == DAT_FWDDATA && lnk_dato_flit[DAT_LAST_LSB])
        fwd_open--;
      if (lnk_req_valid) begin
        if (lnk_req_flit[REQ_OP_LSB+:3] == REQ_WB) begin
          if (home_out_wb == 0) fail("ReqWB without a writeback credit");
          home_out_wb--;
        end else begin
          if (home_out_gen == 0) fail("request without a general credit");
          home_out_gen--;
        end
        arrivals.push_back(lnk_req_flit);
      end
      if (lnk_rspo_valid) begin
        if (home_out_rsp == 0) fail("RSP without a credit");
        home_out_rsp--;
        home_owe_rsp++;
        recv_rsp(lnk_rspo_flit);
      end
      if (lnk_dato_valid) begin
        if (home_out_dat == 0) fail("DAT without a credit");
        home_out_dat--;
        home_owe_dat++;
        recv_dat(lnk_dato_flit);
      end
      tu_crd_fwd += lnk_fwd_crd;
      tu_crd_rsp += lnk_rspi_crd;
      tu_crd_dat += lnk_dati_crd;
      if (tu_crd_fwd > FWD_DEPTH || tu_crd_rsp > RSP_DEPTH || tu_crd_dat > DAT_DEPTH)
        fail("unit returned too many credits");

      // link state: a sender clears its counters while either level is low
      if (!up) begin
        tu_crd_fwd = 0;
        tu_crd_rsp = 0;
        tu_crd_dat = 0;
      end
      if (up && !link_up_q) begin
        home_out_gen = 0;
        home_out_wb  = 0;
        home_out_rsp = 0;
        home_out_dat = 0;
        home_owe_gen = HOME_GEN;
        home_owe_wb  = HOME_WB;
        home_owe_rsp = HOME_RSP;
        home_owe_dat = HOME_DAT;
      end
      link_up_q = up;

      // Quiesce phase A: after the first cycle only PutM is taken, and FWD
      // credits flow as usual. The level falls only with no request
      // outstanding, stays low at least 3 cycles, and rises again with no FWD
      // credit returned (phase B). A PutM presented in phase B sends the unit
      // back to phase A. Quiet rises no earlier than 4 cycles after the rise,
      // with every forward answered, no snoop open and no request
      // outstanding, and stays high until quiesce falls.
      if (mtu_quiesce) begin
        automatic bit put_back = 0;
        if (quiesce_phase != 0 && l1_req_valid && l1_req_ready && l1_req_op != MTU_OP_PUTM)
          fail("L1 request other than PutM taken while quiesce is high");
        case (quiesce_phase)
          0: quiesce_phase = 1;
          1: begin
            if (lnk_fwd_crd) fwd_crd_phase_a++;
            if (!lnk_rdy_o) begin
              automatic bit busy;
              busy = arrivals.size() > 0 || held.size() > 0 || rsp_q.size() > 0 || dat_q.size() > 0;
              busy |= lnk_req_valid || lnk_rspi_valid || lnk_dati_valid;
              for (int i = 0; i < NL; i++) busy |= pv[i];
              if (busy) fail("lnk_rdy_o fell on quiesce with a request outstanding");
              quiesce_phase = 2;
              quiesce_count = 1;
            end
          end
          2: begin
            if (lnk_rdy_o) begin
              if (quiesce_count < 3)
                fail($sformatf("lnk_rdy_o low for %0d cycles on quiesce", quiesce_count));
              quiesce_phase = 3;
              quiesce_count = 0;
            end else begin
              quiesce_count++;
            end
          end
          3: begin
            quiesce_count++;
            if (lnk_fwd_crd) fail("FWD credit returned in phase B of quiesce");
            if (l1_req_valid && l1_req_op == MTU_OP_PUTM) begin
              quiesce_phase = 1;
              quiet_seen = 0;
              put_back = 1;
            end
          end
          default: ;
        endcase
        if (mtu_quiet && !put_back) begin
          automatic bit open;
          open = !up || quiesce_phase != 3 || quiesce_count < 4 || fwd_open != 0 || snp_busy || l1_snp_valid;
          open |= arrivals.size() > 0;
          for (int i = 0; i < NL; i++) open |= (lpend[i] != 0) || pv[i] || hs[i] == H_PAY;
          if (open)
            fail($sformatf(
                 "mtu_quiet high with work left: up %0d phase %0d rise %0d forwards %0d snoop %0d",
                 up,
                 quiesce_phase,
                 quiesce_count,
                 fwd_open,
                 snp_busy
                 ));
          quiet_seen = 1;
        end else if (!mtu_quiet && quiet_seen) begin
          fail("mtu_quiet fell while quiesce is high");
          quiet_seen = 0;
        end
      end else begin
        quiesce_phase = 0;
        quiet_seen = 0;
        if (mtu_quiet && !quiesce_q) fail("mtu_quiet high without quiesce");
      end
      quiesce_q = mtu_quiesce;

      // home: take one arrival, serve one line, maybe start a forward
      if (arrivals.size() > 0 && $urandom_range(99) >= stall_pct) begin
        arrival = arrivals.pop_front();
        if (arrival[REQ_OP_LSB+:3] == REQ_WB) home_owe_wb++;
        else home_owe_gen++;
        recv_req(arrival);
      end
      for (int i = 0; i < NL; i++)
      if (pv[i] && !pstarted[i] && hs[i] == H_IDLE && !(pop[i] == REQ_WB && hold_wb_lines[i]))
        serve_request(i);
      for (int i = 0; i < NL; i++)
      if (burst_lines[i] && hs[i] == H_IDLE && !pv[i]) begin
        start_fwd(i, burst_op, burst_mask & own[i], 0, (burst_mask & own[i]) == 0);
        burst_lines[i] = 0;
      end
      if (ph_force && hs[ph_force_line] == H_IDLE && !pv[ph_force_line]) begin
        start_fwd(ph_force_line, ph_force_op, ph_force_mask, 0, ph_force_notowner);
        ph_force = 0;
      end
      if (random_home && $urandom_range(99) < 4) begin
        li = $urandom_range(NL - 1);
        home_random(li);
      end
      foreach (held[h]) if (held[h].release_at <= now) dat_q.push_back(held[h].flit);
      held = held.find(h) with (h.release_at > now);

      // credit and flit stalls come in bursts now and then
      if (random_l1 && (now % 3000) == 0) stall_pct = 92;
      if ((now % 3000) == 400) stall_pct = 20;

      // home to DUT, with random stalls
      lnk_fwd_valid  <= 1'b0;
      lnk_rspi_valid <= 1'b0;
      lnk_dati_valid <= 1'b0;
      if (up && fwd_q.size() > 0 && tu_crd_fwd > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_fwd_valid <= 1'b1;
        lnk_fwd_flit  <= fwd_q.pop_front();
        tu_crd_fwd--;
        fwd_open++;
      end
      if (up && rsp_q.size() > 0 && tu_crd_rsp > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_rspi_valid <= 1'b1;
        lnk_rspi_flit  <= rsp_q.pop_front();
        tu_crd_rsp--;
      end
      if (up && dat_q.size() > 0 && tu_crd_dat > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_dati_valid <= 1'b1;
        lnk_dati_flit  <= dat_q.pop_front();
        tu_crd_dat--;
      end

      // home credits to the DUT
      lnk_req_crd_gen <= 1'b0;
      lnk_req_crd_wb  <= 1'b0;
      lnk_rspo_crd    <= 1'b0;
      lnk_dato_crd    <= 1'b0;
      if (up && home_owe_gen > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_req_crd_gen <= 1'b1;
        home_owe_gen--;
        home_out_gen++;
      end
      if (up && home_owe_wb > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_req_crd_wb <= 1'b1;
        home_owe_wb--;
        home_out_wb++;
      end
      if (up && home_owe_rsp > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_rspo_crd <= 1'b1;
        home_owe_rsp--;
        home_out_rsp++;
      end
      if (up && home_owe_dat > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_dato_crd <= 1'b1;
        home_owe_dat--;
        home_out_dat++;
      end

      // L1 snoop answers
      l1_sna_valid <= 1'b0;
      if (snp_busy) begin
        snp_cnt--;
        if (snp_cnt == 0) begin
          l1_sna_valid <= 1'b1;
          l1_sna_had <= snp_had;
          l1_sna_data <= snp_data;
          l1_sna_poison <= snp_pois;
          snp_busy = 0;
        end
      end
      l1_snp_ready <= !snp_busy && ($urandom_range(99) >= stall_pct);

      // L1 requests
      if (!lreq_v && l1_force && (lpend[l1_force_line] == 0 || l1_force_over)) begin
        if (lpend[l1_force_line] == MTU_OP_PUTM + 1) begin
          put_over[l1_force_line] = 1;
          put_id[l1_force_line]   = lid[l1_force_line];
        end
        l1_force_over = 0;
        for (int n = 0; n < l1_force_writes; n++)
        if (l1_may_write(l1_force_line)) l1_write(l1_force_line);
        l1_issue(l1_force_line, l1_force_op);
        l1_force = 0;
      end else if (random_l1 && $urandom_range(99) < 30) begin
        l1_random();
      end
      l1_req_valid <= lreq_v;

      // an Inv of the line in flight while a GetS waits may stop the install
      for (int i = 0; i < NL; i++) begin
        if (hs[i] == H_INV && (lpend[i] == MTU_OP_GETS + 1 || (lreq_v && lreq_line == i)))
          allow_noinst[i] = 1;
        if (lpend[i] == 0 && !(lreq_v && lreq_line == i)) allow_noinst[i] = 0;
      end

      // coherence: a valid L1 copy always holds the newest data
      for (int i = 0; i < NL; i++)
      if (st[i] != ST_I)
        for (int k = 0; k < W; k++)
        if (l1d[i][k] !== truth[i][k])
          fail($sformatf(
               "line %0d word %0d: L1 holds %h in state %0d, newest is %h",
               i,
               k,
               l1d[i][k],
               st[i],
               truth[i][k]
               ));
      if (mtu_proto_err && !expect_proto) fail("protocol error flagged");

      // a forward parked for a response waits only while that response is due
      for (int h = 0; h < FWD_DEPTH; h++)
      if (dut.u_fwd.hb_valid_q[h] && !dut.u_fwd.hb_ready_q[h]) begin
        int sl;
        sl = int'(dut.u_fwd.hb_slot_q[h]);
        if (!dut.slot_valid_q[sl] || dut.slot_laddr_q[sl] != dut.u_fwd.hb_flit_q[h][FWD_LADDR_LSB+:TU_LADDR_W])
          fail($sformatf(
               "a parked forward lost the response it waits for: entry %0d slot %0d valid %0d %h %h",
               h,
               sl,
               dut.slot_valid_q[sl],
               dut.slot_laddr_q[sl],
               dut.u_fwd.hb_flit_q[h][FWD_LADDR_LSB+:TU_LADDR_W]
               ));
      end

      // internal corners, counted for coverage only
      if (dut.u_fwd.class_hold && dut.slot_done[dut.u_fwd.hit_slot_idx]) events[EV_HOLD_RACE]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic l1_do(input int i, input logic [1:0] op, input int writes);
    int start_cnt = lrsp_cnt[i];
    int t = 0;
    l1_force_line = i;
    l1_force_op = op;
    l1_force_writes = writes;
    l1_force = 1;
    while (lrsp_cnt[i] == start_cnt && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 2000) fail($sformatf("line %0d: L1 request op %0d never answered", i, op));
  endtask

  // an L1 request that is only started, for requests the home keeps waiting
  task automatic l1_start(input int i, input logic [1:0] op);
    int t = 0;
    l1_force_line = i;
    l1_force_op = op;
    l1_force_writes = 0;
    l1_force = 1;
    while ((l1_force || lreq_v) && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 2000) fail($sformatf("line %0d: L1 request op %0d never taken", i, op));
  endtask

  // One line through PutM, with the home keeping the ReqWB until the listed
  // forwards have crossed it. With early set, the L1 asks for the line again
  // before RspWB, and the unit must hold that request until RspWB.
  task automatic wb_order(input int i, input bit early, input logic [2:0] ops[$]);
    int t = 0;
    if (st[i] != ST_M) l1_do(i, (st[i] == ST_S) ? MTU_OP_UPGRADE : MTU_OP_GETM, 0);
    settle();
    hold_wb_lines[i] = 1'b1;
    l1_start(i, MTU_OP_PUTM);
    while (!pv[i]) @(posedge clk);
    if (early) begin
      l1_force_over = 1;
      l1_force_line = i;
      l1_force_op = MTU_OP_GETM;
      l1_force_writes = 0;
      l1_force = 1;
      cycles(40);
      if (!lreq_v || lpend[i] != MTU_OP_PUTM + 1)
        fail($sformatf("line %0d: request taken over a ReqWB", i));
    end
    cross_line = i;
    cross_ops = ops;
    hold_wb_lines[i] = 1'b0;
    settle();
    if (cross_ops.size() != 0)
      fail($sformatf("line %0d: %0d crossing forwards never sent", i, cross_ops.size()));
    cross_line = -1;
    cross_ops.delete();
    if (early && st[i] != ST_M) fail($sformatf("line %0d: request behind the ReqWB not served", i));
    if (!early && st[i] != ST_I) fail($sformatf("line %0d: still held after PutM", i));
  endtask

  // A malformed or unexpected home message sets the sticky error, is dropped
  // or answered NotOwner, and the unit goes on serving requests.
  localparam PE_RSP_IDLE = 0;
  localparam PE_RSP_CLIENT = 1;
  localparam PE_DAT_IDLE = 2;
  localparam PE_DAT_RANGE = 3;
  localparam PE_FWD_DST = 4;
  localparam PE_FWD_MASK = 5;
  localparam PE_PART_RVKO = 6;
  localparam PE_PART_REQO = 7;
  localparam PE_PART_REQODATA = 8;
  localparam PE_PART_REQS = 9;
  localparam PE_N = 10;
  logic [2:0] pe_part_op[4] = '{FWD_RVKO, FWD_REQO, FWD_REQODATA, FWD_REQS};

  task automatic proto_case(input int kind);
    logic [FWD_W-1:0] f;
    logic [RSP_W-1:0] r;
    logic [DAT_W-1:0] d;
    int t = 0;
    int snoops = 0;
    if (kind >= PE_PART_RVKO) begin
      l1_do(7, (st[7] == ST_S) ? MTU_OP_UPGRADE : MTU_OP_GETM, 0);
      settle();
    end
    snoops = snoops_seen;
    expect_proto = 1;
    case (kind)
      PE_RSP_IDLE:  rsp_q.push_back(mk_rsp(RSP_RSPWB, 1, 8'h81, 6'd0, ERR_NONE));
      PE_RSP_CLIENT: begin
        r = mk_rsp(RSP_PULL, 1, 8'h80, 6'd0, ERR_NONE);
        r[RSP_CLIENT_LSB+:5] = 5'(CLIENT_ID + 1);
        rsp_q.push_back(r);
      end
      PE_DAT_IDLE:  dat_q.push_back(mk_dat(DAT_RSPS, 1, 8'h02, 0, 1));
      PE_DAT_RANGE: dat_q.push_back(mk_dat(DAT_RSPODATA, 1, 8'h7F, 0, 1));
      default: begin
        // a partial take reaches a unit only from a home that does not
        // treat it as a line-granular owner, so it is malformed
        f = mk_fwd((kind >= PE_PART_RVKO) ? pe_part_op[kind-PE_PART_RVKO] : FWD_RVKO, 7, W'(3),
                   6'd7);
        if (kind == PE_FWD_DST) f[FWD_DST_LSB+:5] = 5'(CLIENT_ID + 1);
        else if (kind == PE_FWD_MASK) f[FWD_WMASK_LSB+:32] = 32'd0;
        fop[7] = f[FWD_OP_LSB+:3];
        fmask[7] = f[FWD_WMASK_LSB+:W];
        fearly[7] = 0;
        fexpect_no[7] = 1;
        fgot[7] = '0;
        hs[7] = H_FWD;
        fwd_q.push_back(f);
      end
    endcase
    while (!mtu_proto_err && t < 500) begin
      @(posedge clk);
      t++;
    end
    if (!mtu_proto_err) fail($sformatf("malformed message %0d not flagged", kind));
    settle();
    if (kind >= PE_PART_RVKO) begin
      if (snoops_seen != snoops) fail($sformatf("partial forward %0d reached the L1", kind));
      if (st[7] != ST_M) fail($sformatf("line 7 left M on partial forward %0d", kind));
      events[EV_PARTIAL]++;
    end
    l1_do(1, (st[1] == ST_S) ? MTU_OP_UPGRADE : (st[1] == ST_M) ? MTU_OP_PUTM : MTU_OP_GETS, 0);
    settle();
    reset_then_access(5, 2, MTU_OP_GETM);
    settle();
    expect_proto = 0;
  endtask

  task automatic home_do(input int i, input logic [2:0] op, input logic [W-1:0] mask,
                         input bit expect_no);
    int start_cnt = ph_done_cnt[i];
    int t = 0;
    ph_force_line = i;
    ph_force_op = op;
    ph_force_mask = mask;
    ph_force_notowner = expect_no;
    ph_force = 1;
    while (ph_done_cnt[i] == start_cnt && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 2000) fail($sformatf("line %0d: forward op %0d never answered", i, op));
  endtask

  task automatic settle();
    int t = 0;
    bit busy = 1;
    while (busy && t < 5000) begin
      @(posedge clk);
      t++;
      busy = lreq_v || snp_busy || held.size() > 0 || fwd_q.size() > 0 || rsp_q.size() > 0 || dat_q.size() > 0 || arrivals.size() > 0;
      for (int i = 0; i < NL; i++) busy |= (lpend[i] != 0) || pv[i] || (hs[i] != H_IDLE);
    end
    if (busy) begin
      fail("traffic did not drain");
      for (int i = 0; i < NL; i++)
      $display(
          "  line %0d: hs %0d pv %0d op %0d lpend %0d st %0d own %h sharer %0d",
          i,
          hs[i],
          pv[i],
          pop[i],
          lpend[i],
          st[i],
          own[i],
          sharer[i]
      );
      $display("  engine %0d hold valid %b ready %b slots %b wbs %b lreq %0d line %0d",
               dut.u_fwd.fe_state_q, dut.u_fwd.hb_valid_q, dut.u_fwd.hb_ready_q, dut.slot_valid_q,
               dut.wb_valid_q, lreq_v, lreq_line);
    end
  endtask

  // Reset the unit and present an L1 request in the first cycle after the
  // reset. rst_n is released at the falling edge, so the request is valid at
  // the first rising edge the unit sees out of reset.
  task automatic reset_then_access(input int len, input int i, input logic [1:0] op);
    int start_cnt;
    int t = 0;
    rst_n <= 1'b0;
    cycles(len);
    @(negedge clk);
    rst_n = 1'b1;
    mtu_quiesce = 1'b0;
    start_cnt = lrsp_cnt[i];
    l1_issue(i, op);
    l1_req_valid = 1'b1;
    while (lrsp_cnt[i] == start_cnt && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 2000)
      fail($sformatf("line %0d: L1 request op %0d after the reset never answered", i, op));
  endtask

  // Quiesce with forwards arriving around the rise of quiesce: Inv of the
  // S lines 0 and 4, RvkO of 1, ReqV of 2, ReqS of 3 and ReqO of 5, all in
  // M. A GetS of line 7 is outstanding, with its RspS held for 30 cycles,
  // and a GetM of line 6 is presented while quiesce is high. Quiesce rises
  // off cycles after the first forward is sent. Once quiet, the unit is
  // reset alone, or quiesce falls and the unit resumes.
  task automatic quiesce_case(input int off, input bit with_reset);
    int t = 0;
    int save_stall = stall_pct;
    for (int i = 0; i < 8; i++) begin
      int want = (i == 0 || i == 4) ? ST_S : (i < 6) ? ST_M : ST_I;
      if (st[i] != want) begin
        if (st[i] == ST_M) l1_do(i, MTU_OP_PUTM, 0);
        else if (st[i] == ST_S) st[i] = ST_I;
        settle();
        if (want == ST_S) l1_do(i, MTU_OP_GETS, 0);
        if (want == ST_M) l1_do(i, MTU_OP_GETM, 0);
        settle();
      end
    end
    stall_pct = 0;
    rsp_delay = 30;
    l1_start(7, MTU_OP_GETS);
    while (!pstarted[7] && t < 200) begin
      @(posedge clk);
      t++;
    end
    rsp_delay = 0;
    start_inv(0, A_WRITE);
    start_fwd(1, FWD_RVKO, ALL, 0, 0);
    start_fwd(2, FWD_REQV, rand_subset(ALL, 0), 0, 0);
    start_fwd(3, FWD_REQS, ALL, 0, 0);
    start_inv(4, A_WRITE);
    start_fwd(5, FWD_REQO, ALL, 0, 0);
    t = 0;
    while (!lnk_fwd_valid && t < 200) begin
      @(negedge clk);
      t++;
    end
    repeat (off) @(negedge clk);
    mtu_quiesce = 1'b1;
    l1_force_line = 6;
    l1_force_op = MTU_OP_GETM;
    l1_force_writes = 0;
    l1_force = 1;
    t = 0;
    while (!mtu_quiet && t < 3000) begin
      @(negedge clk);
      t++;
    end
    if (!mtu_quiet) fail($sformatf("mtu_quiet low %0d cycles after quiesce", t));
    cycles(20);
    if (lpend[6] != 0) fail("GetM of line 6 taken while quiesce is high");
    if (lpend[7] != 0) fail("GetS of line 7 not answered before quiet");
    events[with_reset?EV_QUIESCE_RESET : EV_QUIESCE_RESUME]++;
    stall_pct = save_stall;
    if (with_reset) begin
      reset_then_access(3 + off, 2, MTU_OP_GETM);
    end else begin
      @(negedge clk);
      mtu_quiesce = 1'b0;
    end
    settle();
    if (!with_reset && (lpend[6] != 0 || st[6] != ST_M))
      fail("GetM of line 6 not served after quiesce fell");
    cycles(20);
    if (tu_crd_fwd != FWD_DEPTH || tu_crd_rsp != RSP_DEPTH || tu_crd_dat != DAT_DEPTH)
      fail($sformatf(
           "credits after quiesce: fwd %0d rsp %0d dat %0d", tu_crd_fwd, tu_crd_rsp, tu_crd_dat));
  endtask

  // Phase A of quiesce: a GetS of line 7 is outstanding, with its RspS held
  // for 80 cycles, when quiesce rises. A PutM of line 3 is then taken, and an
  // Inv of the S line 0 and an RvkO of the M line 1 are answered with their
  // FWD credits returned, all before the level falls. Quiesce falls once the
  // unit is quiet.
  task automatic phase_a_case();
    int t = 0;
    int crd;
    int save_stall = stall_pct;
    for (int i = 0; i < 8; i++) begin
      int want = (i == 0) ? ST_S : (i == 1 || i == 3) ? ST_M : ST_I;
      if (st[i] != want) begin
        if (st[i] == ST_M) l1_do(i, MTU_OP_PUTM, 0);
        else if (st[i] == ST_S) st[i] = ST_I;
        settle();
        if (want == ST_S) l1_do(i, MTU_OP_GETS, 0);
        if (want == ST_M) l1_do(i, MTU_OP_GETM, 0);
        settle();
      end
    end
    stall_pct = 0;
    rsp_delay = 80;
    l1_start(7, MTU_OP_GETS);
    while (!pstarted[7] && t < 200) begin
      @(posedge clk);
      t++;
    end
    rsp_delay = 0;
    @(negedge clk);
    mtu_quiesce = 1'b1;
    cycles(2);
    l1_start(3, MTU_OP_PUTM);
    if (quiesce_phase != 1) fail("PutM of line 3 not taken in phase A");
    crd = fwd_crd_phase_a;
    start_inv(0, A_WRITE);
    start_fwd(1, FWD_RVKO, ALL, 0, 0);
    t = 0;
    while ((hs[0] != H_IDLE || hs[1] != H_IDLE || fwd_crd_phase_a < crd + 2) && quiesce_phase == 1 && t < 300) begin
      @(negedge clk);
      t++;
    end
    if (quiesce_phase != 1 || hs[0] != H_IDLE || hs[1] != H_IDLE)
      fail("Inv and RvkO not answered in phase A");
    if (fwd_crd_phase_a < crd + 2)
      fail($sformatf("%0d FWD credits returned in phase A, expected 2", fwd_crd_phase_a - crd));
    if (lpend[7] == 0) fail("GetS of line 7 answered before the forwards of phase A");
    t = 0;
    while (!mtu_quiet && t < 3000) begin
      @(negedge clk);
      t++;
    end
    if (!mtu_quiet) fail($sformatf("mtu_quiet low %0d cycles after quiesce", t));
    if (lpend[7] != 0 || lpend[3] != 0) fail("GetS of line 7 or PutM of line 3 open at quiet");
    if (st[3] != ST_I || own[3] != 0) fail("line 3 held after its PutM in phase A");
    events[EV_QUIESCE_PHASE_A]++;
    stall_pct = save_stall;
    @(negedge clk);
    mtu_quiesce = 1'b0;
    settle();
    cycles(20);
    if (tu_crd_fwd != FWD_DEPTH || tu_crd_rsp != RSP_DEPTH || tu_crd_dat != DAT_DEPTH)
      fail($sformatf(
           "credits after phase A: fwd %0d rsp %0d dat %0d", tu_crd_fwd, tu_crd_rsp, tu_crd_dat));
  endtask

  // A GetS of line i meets an RspO+data for its txn, or a RspErr for its
  // txn routed to another unit. The flit is dropped and flagged, and the
  // GetS is answered by its own RspS.
  task automatic drop_case(input bit wrong_kind, input int i);
    int t = 0;
    if (st[i] == ST_M) l1_do(i, MTU_OP_PUTM, 0);
    settle();
    if (st[i] == ST_S) st[i] = ST_I;
    expect_proto = 1;
    force_wrong_kind = wrong_kind;
    force_misroute = !wrong_kind;
    l1_do(i, MTU_OP_GETS, 0);
    force_wrong_kind = 0;
    force_misroute   = 0;
    if (!mtu_proto_err)
      fail($sformatf(
           "%s did not set mtu_proto_err", wrong_kind ? "RspO+data for a ReqS" : "misrouted RspErr"
           ));
    if (st[i] != ST_S) fail($sformatf("line %0d: GetS not answered by its RspS", i));
    settle();
    events[wrong_kind?EV_DROP_KIND : EV_DROP_ROUTE]++;
    reset_then_access(5, 0, MTU_OP_GETS);
    settle();
    expect_proto = 0;
    if (mtu_proto_err) fail("mtu_proto_err still set after the reset");
  endtask

  // stimulus seed, +seed=n
  int seed = 1;

  initial begin
    int unused_seed;
    void'($value$plusargs("seed=%d", seed));
    unused_seed = $urandom(seed);
    for (int i = 0; i < NL; i++) begin
      for (int k = 0; k < W; k++) begin
        mem[i][k]   = $urandom;
        truth[i][k] = mem[i][k];
      end
      mem_pois[i] = '0;
      truth_pois[i] = '0;
      l1p[i] = '0;
      lseq[i] = 0;
      lrsp_cnt[i] = 0;
      ph_done_cnt[i] = 0;
    end
    lnk_rdy_i = 1'b0;
    l1_req_valid = 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    cycles(3);
    lnk_rdy_i = 1'b1;
    cycles(10);

    // Inv during ReqS: answer at once, serve the one access, do not install
    force_inv_reqs = 1;
    l1_do(0, MTU_OP_GETS, 0);
    force_inv_reqs = 0;
    settle();
    if (st[0] != ST_I) fail("line 0 installed after Inv crossed ReqS");

    // Inv during an upgrade: the upgrade completes with new data
    l1_do(1, MTU_OP_GETS, 0);
    force_inv_upg = 1;
    l1_do(1, MTU_OP_UPGRADE, 0);
    force_inv_upg = 0;
    settle();
    if (st[1] != ST_M) fail("line 1 not in M after the upgrade");

    // RvkO, ReqO and ReqO+data take the whole M line
    l1_do(2, MTU_OP_GETM, 4);
    settle();
    l1_do(3, MTU_OP_GETM, 0);
    settle();
    l1_force_writes = 0;
    home_do(3, FWD_RVKO, ALL, 0);
    settle();
    if (st[3] != ST_I || own[3] != 0) fail("line 3 not released after RvkO");
    l1_do(3, MTU_OP_GETM, 0);
    home_do(3, FWD_REQO, ALL, 0);
    settle();
    l1_do(3, MTU_OP_GETM, 0);
    home_do(3, FWD_REQODATA, ALL, 0);
    settle();

    // forwarded ReqV keeps M, forwarded ReqS downgrades
    l1_do(4, MTU_OP_GETM, 0);
    home_do(4, FWD_REQV, W'(16'h00F0), 0);
    if (st[4] != ST_M) fail("line 4 left M on a forwarded ReqV");
    home_do(4, FWD_REQS, ALL, 0);
    settle();
    if (st[4] != ST_S || !sharer[4]) fail("line 4 not shared after a forwarded ReqS");

    // forward crossing a writeback, answered from the kept copy
    foreach (force_fwd_op_list[n]) begin
      l1_do(5, MTU_OP_GETM, 0);
      force_wb_cross = 1;
      force_fwd_op   = force_fwd_op_list[n];
      l1_do(5, MTU_OP_PUTM, 0);
      force_wb_cross = 0;
      settle();
    end

    // forward before the RspO+data it depends on, held until the response
    foreach (force_fwd_op_list[n]) begin
      force_fwd_early = 1;
      force_fwd_op = force_fwd_op_list[n];
      l1_do(6, (st[6] == ST_S) ? MTU_OP_UPGRADE : MTU_OP_GETM, 0);
      force_fwd_early = 0;
      settle();
      if (st[6] == ST_M) l1_do(6, MTU_OP_PUTM, 0);
      settle();
    end

    // Both writeback buffers wait for RspWB while RvkOs for four other M
    // lines arrive, and the forwards that cross the writebacks come only
    // after them. The TAKEs need no buffer, so they and the crossing
    // forwards all get through.
    for (int i = 0; i < 6; i++) begin
      if (st[i] != ST_M) l1_do(i, (st[i] == ST_S) ? MTU_OP_UPGRADE : MTU_OP_GETM, 0);
      settle();
    end
    hold_wb_lines = 8'b0000_0011;
    l1_start(0, MTU_OP_PUTM);
    l1_start(1, MTU_OP_PUTM);
    while (!(pv[0] && pv[1])) @(posedge clk);
    burst_op = FWD_RVKO;
    burst_mask = ALL;
    burst_lines = 8'b0011_1100;
    cycles(200);
    force_wb_cross = 1;
    force_fwd_op   = FWD_RVKO;
    hold_wb_lines  = '0;
    while (!(pcrossed[0] && pcrossed[1])) @(posedge clk);
    force_wb_cross = 0;
    settle();
    for (int i = 0; i < 6; i++)
    if (st[i] != ST_I) fail($sformatf("line %0d still held after the TAKE flood", i));

    // every order of crossing forwards, RspWB and a new own request of a line
    wb_order(6, 0, '{FWD_REQV, FWD_RVKO});
    wb_order(6, 0, '{FWD_REQV, FWD_REQO});
    wb_order(6, 0, '{FWD_REQV, FWD_REQV, FWD_REQODATA});
    wb_order(6, 0, '{FWD_REQV, FWD_REQS});
    wb_order(6, 1, '{});
    wb_order(6, 1, '{FWD_REQODATA});
    wb_order(6, 1, '{FWD_REQV, FWD_REQS});
    home_do(6, FWD_RVKO, ALL, 0);
    settle();
    wb_order(6, 0, '{FWD_REQO});
    home_do(6, FWD_RVKO, ALL, 1);
    home_do(6, FWD_REQODATA, ALL, 1);
    settle();

    // RvkO for words the unit does not own
    home_do(7, FWD_RVKO, ALL, 1);
    settle();

    // error response
    force_err = 1;
    l1_do(7, MTU_OP_GETS, 0);
    force_err = 0;
    settle();

    // a poisoned line through GetM, PutM, snoop answers and the writeback copy
    mem_pois[7]   = G'(5);
    truth_pois[7] = mem_pois[7];
    l1_do(7, MTU_OP_GETM, 2);
    l1_do(7, MTU_OP_PUTM, 0);
    settle();
    if (mem_pois[7] != G'(5)) fail("poison lost through PutM");
    l1_do(7, MTU_OP_GETM, 0);
    home_do(7, FWD_REQV, ALL, 0);
    home_do(7, FWD_RVKO, ALL, 0);
    settle();
    l1_do(7, MTU_OP_GETM, 0);
    force_wb_cross = 1;
    force_fwd_op   = FWD_RVKO;
    l1_do(7, MTU_OP_PUTM, 0);
    force_wb_cross = 0;
    settle();
    if (mem_pois[7] != G'(5)) fail("poison lost through the writeback copy");

    // random traffic with every race enabled
    race_pct = 15;
    random_l1 = 1;
    random_home = 1;
    cycles(20000);

    // reset in mid-traffic, then an access in the first cycle after it
    random_l1   = 0;
    random_home = 0;
    reset_then_access(5, 0, MTU_OP_GETS);
    settle();

    // every writeback buffer in use before the first forward after reset
    race_pct = 0;
    l1_do(2, MTU_OP_GETM, 0);
    l1_do(3, MTU_OP_GETM, 0);
    hold_wb_lines = 8'b0000_1100;
    l1_start(2, MTU_OP_PUTM);
    l1_start(3, MTU_OP_PUTM);
    if (dut.wb_valid_q != '1) fail("writeback buffers not all in use after reset");
    hold_wb_lines = '0;
    settle();
    race_pct = 15;

    random_l1 = 1;
    random_home = 1;
    cycles(15000);
    random_l1   = 0;
    random_home = 0;
    settle();
    cycles(50);

    // A refused writeback frees its buffer and hands the line back to the
    // L1, which the home still records as owner. A forward that moved the
    // line out of the writeback copy first leaves the L1 nothing.
    race_pct = 0;
    if (st[1] != ST_M) l1_do(1, (st[1] == ST_S) ? MTU_OP_UPGRADE : MTU_OP_GETM, 0);
    settle();
    force_err = 1;
    force_wb_err = 1;
    l1_do(1, MTU_OP_PUTM, 0);
    if (st[1] != ST_M) fail("line 1 not returned after a refused PutM");
    wb_err_after_cross = 1;
    force_wb_cross = 1;
    force_fwd_op = FWD_REQV;
    l1_do(1, MTU_OP_PUTM, 0);
    if (st[1] != ST_M) fail("line 1 not returned after a refused PutM crossed by a forwarded ReqV");
    foreach (force_fwd_op_list[n]) begin
      if (force_fwd_op_list[n] == FWD_REQV) continue;
      if (st[1] != ST_M) l1_do(1, MTU_OP_GETM, 0);
      force_fwd_op = force_fwd_op_list[n];
      l1_do(1, MTU_OP_PUTM, 0);
      settle();
      if (st[1] != ST_I || own[1] != 0)
        fail($sformatf("line 1 returned after forward %0d took it", force_fwd_op));
    end
    force_wb_cross = 0;
    wb_err_after_cross = 0;
    force_err = 0;
    force_wb_err = 0;
    if (wb_err_seen != 6)
      fail($sformatf("%0d refused writebacks seen by the L1, expected 6", wb_err_seen));
    if (dut.wb_valid_q != '0) fail("writeback buffer kept after RspErr");
    l1_do(1, MTU_OP_GETM, 0);
    l1_do(1, MTU_OP_PUTM, 0);
    settle();
    if (st[1] != ST_I || own[1] != 0) fail("line 1 held after a PutM that followed the refusals");
    cycles(10);

    // a forward of an M line whose PutM is presented but not yet taken
    for (int n = 0; n < 2; n++) begin
      int t = 0;
      if (st[2] == ST_S) st[2] = ST_I;
      if (st[2] != ST_M) l1_do(2, MTU_OP_GETM, 0);
      settle();
      l1_force_line = 2;
      l1_force_op = MTU_OP_PUTM;
      l1_force_writes = 0;
      l1_force = 1;
      while (!lreq_v && t < 200) begin
        @(negedge clk);
        t++;
      end
      start_fwd(2, (n == 0) ? FWD_RVKO : FWD_REQS, ALL, 0, 0);
      settle();
    end

    for (int k = 0; k < PE_N; k++) proto_case(k);
    drop_case(1, 5);
    drop_case(0, 6);
    phase_a_case();
    for (int k = 0; k < 4; k++) begin
      quiesce_case(k, 1);
      quiesce_case(k, 0);
    end
    cycles(50);

    // every receive credit is back with the home
    if (tu_crd_fwd != FWD_DEPTH || tu_crd_rsp != RSP_DEPTH || tu_crd_dat != DAT_DEPTH)
      fail($sformatf(
           "credits not returned: fwd %0d rsp %0d dat %0d", tu_crd_fwd, tu_crd_rsp, tu_crd_dat));

    for (int e = 0; e < EV_N; e++) begin
      $display("  %-28s %0d", ev_name[e], events[e]);
      if (events[e] == 0) fail($sformatf("case never exercised: %s", ev_name[e]));
    end
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_mesi_tu LINE_BYTES=%0d SEED=%0d", LINE_BYTES, seed);
      $finish;
    end else begin
      $display("FAIL tb_mesi_tu LINE_BYTES=%0d SEED=%0d errors=%0d", LINE_BYTES, seed, errors);
      $fatal(1);
    end
  end

  initial begin
    #400000;
    $display("FAIL tb_mesi_tu timeout");
    $fatal(1);
  end

endmodule
