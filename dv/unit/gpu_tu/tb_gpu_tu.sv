// ============================================================================
// tb_gpu_tu.sv : GPU translation unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_gpu_tu #(
    parameter LINE_BYTES = 64
);

  localparam PADDR_WIDTH = 48;
  localparam NUM_SLICES = 4;
  localparam CLIENT_ID = 9;
  localparam MISS_ENTRIES = 4;
  localparam LOAD_ENTRIES = 8;
  localparam WRITE_ENTRIES = 4;
  localparam L1_ID_W = 8;
  localparam FWD_DEPTH = 2;
  localparam RSP_DEPTH = 4;
  localparam DAT_DEPTH = 4;

  `include "shn_msg.vh"
  `include "shn_home.vh"
  `include "shn_tu.vh"

  localparam NL = 6;
  localparam W = TU_WORDS;
  localparam C = TU_CHUNKS;
  localparam HOME_GEN = 4;
  localparam HOME_RSP = 4;
  localparam HOME_DAT = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  logic l1_acc_valid;
  logic l1_acc_ready;
  logic [2:0] l1_acc_op;
  logic [TU_LADDR_W-1:0] l1_acc_laddr;
  logic [W-1:0] l1_acc_wmask;
  logic [LINE_BYTES-1:0] l1_acc_be;
  logic [TU_LINE_W-1:0] l1_acc_data;
  logic [2:0] l1_acc_amo_op;
  logic l1_acc_amo_size;
  logic [L1_ID_W-1:0] l1_acc_id;
  logic l1_rsp_valid;
  logic [L1_ID_W-1:0] l1_rsp_id;
  logic [2:0] l1_rsp_op;
  logic [TU_LINE_W-1:0] l1_rsp_data;
  logic [W-1:0] l1_rsp_wmask;
  logic l1_rsp_install;
  logic l1_rsp_err;
  logic l1_rsp_poison;
  logic l1_inv_valid;
  logic l1_inv_ready;
  logic gtu_proto_err;
  logic gtu_quiesce = 1'b0;
  logic gtu_quiet;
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

  shn_gpu_tu #(
      .CLIENT_ID    (CLIENT_ID),
      .NUM_SLICES   (NUM_SLICES),
      .LINE_BYTES   (LINE_BYTES),
      .PADDR_WIDTH  (PADDR_WIDTH),
      .MISS_ENTRIES (MISS_ENTRIES),
      .LOAD_ENTRIES (LOAD_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES),
      .L1_ID_W      (L1_ID_W),
      .FWD_DEPTH    (FWD_DEPTH),
      .RSP_DEPTH    (RSP_DEPTH),
      .DAT_DEPTH    (DAT_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_acc_valid   (l1_acc_valid),
      .l1_acc_ready   (l1_acc_ready),
      .l1_acc_op      (l1_acc_op),
      .l1_acc_laddr   (l1_acc_laddr),
      .l1_acc_wmask   (l1_acc_wmask),
      .l1_acc_be      (l1_acc_be),
      .l1_acc_data    (l1_acc_data),
      .l1_acc_amo_op  (l1_acc_amo_op),
      .l1_acc_amo_size(l1_acc_amo_size),
      .l1_acc_id      (l1_acc_id),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_id      (l1_rsp_id),
      .l1_rsp_op      (l1_rsp_op),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_wmask   (l1_rsp_wmask),
      .l1_rsp_install (l1_rsp_install),
      .l1_rsp_err     (l1_rsp_err),
      .l1_rsp_poison  (l1_rsp_poison),
      .l1_inv_valid   (l1_inv_valid),
      .l1_inv_ready   (l1_inv_ready),
      .gtu_proto_err  (gtu_proto_err),
      .gtu_quiesce    (gtu_quiesce),
      .gtu_quiet      (gtu_quiet),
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

  localparam EV_STALE = 0;
  localparam EV_NO_MERGE = 1;
  localparam EV_RELEASE_WAIT = 2;
  localparam EV_FWD = 3;
  localparam EV_MERGE = 4;
  localparam EV_HIT = 5;
  localparam EV_CAS_OK = 6;
  localparam EV_ATOMIC64 = 7;
  localparam EV_STORE_MARK = 8;
  localparam EV_POIS_LOAD = 9;
  localparam EV_POIS_AMO = 10;
  localparam EV_CAS_LANES = 11;
  localparam EV_DROP = 12;
  localparam EV_QUIESCE_RESET = 13;
  localparam EV_QUIESCE_RESUME = 14;
  localparam EV_N = 15;
  int events[EV_N];
  string ev_name[EV_N] = '{
      "load across acquire",
      "no merge after acquire",
      "release waits for acks",
      "forward answered",
      "loads merged",
      "L1 hits",
      "CAS success",
      "64-bit atomic",
      "store after load miss",
      "poisoned load",
      "poisoned atomic",
      "CAS compare lanes",
      "home flit dropped",
      "quiesce and reset alone",
      "quiesce and resume"
  };

  function automatic [TU_LADDR_W-1:0] line_addr(input int i);
    line_addr = TU_LADDR_W'(64'h1_7000 + i * 64'h3_0419);
  endfunction

  function automatic int line_of(input logic [TU_LADDR_W-1:0] a);
    line_of = -1;
    for (int i = 0; i < NL; i++) if (line_addr(i) == a) line_of = i;
  endfunction

  function automatic [3:0] home_of(input int i);
    home_of = shn_home_slice(MSG_LADDR_W'(line_addr(i)));
  endfunction

  // ---------------------------------------------------------------------------
  // Home memory and value history
  // ---------------------------------------------------------------------------
  // Every value a word has held is kept with the point at which it was
  // written, so a load result can be checked against the oldest point it may
  // come from. A point is the cycle with the order of the write inside it,
  // because writes of different clients in one cycle are still serialized.

  localparam ORDER_W = 16;

  logic [31:0] mem[NL][W];
  longint writes_this_cycle = 0;
  logic [31:0] hist_val[NL][W][$];
  longint hist_t[NL][W][$];

  function automatic longint write_point();
    return (now <<< ORDER_W) + writes_this_cycle;
  endfunction

  // an acquire bounds loads by the end of its cycle
  function automatic longint cycle_end();
    return ((now + 1) <<< ORDER_W) - 1;
  endfunction

  task automatic mem_write(input int i, input int k, input logic [31:0] v);
    mem[i][k] = v;
    hist_val[i][k].push_back(v);
    writes_this_cycle++;
    hist_t[i][k].push_back(write_point());
  endtask

  // the value was current at some point at or after lb
  function automatic bit fresh(input int i, input int k, input logic [31:0] v, input longint lb);
    for (int n = hist_val[i][k].size() - 1; n >= 0; n--) begin
      if (n < hist_val[i][k].size() - 1 && hist_t[i][k][n+1] <= lb) return 0;
      if (hist_val[i][k][n] == v) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // L1 accesses in flight
  // ---------------------------------------------------------------------------

  typedef struct {
    bit valid;
    logic [2:0] op;
    int line;
    logic [W-1:0] mask;
    logic [LINE_BYTES-1:0] be;
    logic [TU_LINE_W-1:0] data;
    logic [2:0] amo_op;
    bit amo_size;
    longint lb_acq;
    int lb_seq[W];
    int seq;
    longint accept_t;
    bit saw_inv;
  } acc_t;
  acc_t acc[256];

  // writes in acceptance order, matched to REQ arrivals
  int wr_order[$];
  longint applied_t[int];
  logic [63:0] amo_old[int];
  int wr_seq = 0;
  int last_store_seq[NL][W];
  longint last_acq_t = 0;
  bit acq_pending = 0;
  bit acq_inv_seen;

  // local L1 copy
  bit lv[NL][W];
  logic [31:0] lval[NL][W];

  // load lower bound of one word
  function automatic bit lb_of(input int i, input int k, input longint lb_acq, input int sq,
                               output longint lb);
    lb = lb_acq;
    if (sq >= 0) begin
      if (!applied_t.exists(sq)) return 0;
      if (applied_t[sq] > lb) lb = applied_t[sq];
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Home side
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [2:0] op;
    logic [7:0] txn;
    logic [W-1:0] mask;
    logic [2:0] amo;
    bit amo_size;
    int seq;
    logic [5:0] trk;
    bit pulled;
  } hop_t;
  hop_t hq[NL][$];
  bit hop_busy[NL];
  logic [TU_LINE_W-1:0] pay_data[NL];
  logic [LINE_BYTES-1:0] pay_be[NL];
  logic [W-1:0] pay_got[NL];

  logic [FWD_W-1:0] fwd_q[$];
  logic [RSP_W-1:0] rsp_q[$];
  logic [DAT_W-1:0] dat_q[$];
  typedef struct {
    longint release_at;
    bit is_rsp;
    logic [DAT_W-1:0] flit;
  } held_t;
  held_t held[$];
  int tu_crd_fwd;
  int tu_crd_rsp;
  int tu_crd_dat;
  int home_out_gen;
  int home_out_rsp;
  int home_out_dat;
  int home_owe_gen;
  int home_owe_wb;
  int home_owe_rsp;
  int home_owe_dat;
  bit link_up_q;
  int stall_pct = 20;
  int fwd_out = 0;
  logic [5:0] fwd_trk_exp[$];
  logic [2:0] fwd_op_exp[$];

  // scenario controls
  bit random_l1 = 0;
  bit phantom_en = 0;
  bit hold_reqv = 0;
  int hold_reqv_line = -1;
  bit release_held = 0;
  int delay_wt = 0;
  int reqv_count[NL];
  logic [7:0] reqv_txn[NL];
  bit fwd_phase = 0;
  bit expect_proto = 0;
  int force_amo = -1;
  int fwd_open = 0;
  int quiesce_phase = 0;
  int quiesce_count = 0;
  bit quiet_seen = 0;
  bit quiesce_q = 0;
  int fwd_crd_phase_a = 0;

  // granules of one line that the home returns poisoned
  int pois_line = -1;
  logic [TU_GRANULES-1:0] pois_gran = '0;

  function automatic logic [TU_GRANULES-1:0] gran_of(input logic [W-1:0] m);
    for (int g = 0; g < TU_GRANULES; g++) gran_of[g] = m[2*g] || m[2*g+1];
  endfunction

  function automatic [DAT_W-1:0] mk_dat(input logic [2:0] op, input int i, input logic [7:0] txn,
                                        input int c, input logic [W-1:0] m, input bit last,
                                        input logic [TU_LINE_W-1:0] line);
    logic [DAT_W-1:0] d = '0;
    d[DAT_OP_LSB+:3] = op;
    d[DAT_CLIENT_LSB+:5] = 5'(CLIENT_ID);
    d[DAT_SLICE_LSB+:4] = home_of(i);
    d[DAT_TXN_LSB+:8] = txn;
    d[DAT_CHUNK_LSB+:2] = 2'(c);
    d[DAT_WVAL_LSB+:8] = m[c*8+:8];
    for (int b = 0; b < 32; b++) d[DAT_BE_LSB+b] = m[c*8+b/4];
    d[DAT_LAST_LSB] = last;
    d[DAT_DATA_LSB+:256] = line[c*256+:256];
    if (i == pois_line) d[DAT_POISON_LSB+:4] = 4'((pois_gran & gran_of(m)) >> (c * 4));
    return d;
  endfunction

  function automatic [RSP_W-1:0] mk_rsp(input logic [3:0] op, input int i, input logic [7:0] txn,
                                        input logic [5:0] trk);
    logic [RSP_W-1:0] r = '0;
    r[RSP_OP_LSB+:4] = op;
    r[RSP_CLIENT_LSB+:5] = 5'(CLIENT_ID);
    r[RSP_SLICE_LSB+:4] = home_of(i);
    r[RSP_TXN_LSB+:8] = txn;
    r[RSP_TRK_LSB+:6] = trk;
    return r;
  endfunction

  function automatic logic [TU_LINE_W-1:0] mem_line(input int i);
    logic [TU_LINE_W-1:0] v;
    for (int k = 0; k < W; k++) v[32*k+:32] = mem[i][k];
    return v;
  endfunction

  task automatic recv_req(input logic [REQ_W-1:0] q);
    hop_t h;
    int i = line_of(q[REQ_LADDR_LSB+:TU_LADDR_W]);
    logic [W-1:0] m = q[REQ_WMASK_LSB+:W];
    if (q[REQ_SRC_LSB+:5] != 5'(CLIENT_ID)) fail("request with wrong source");
    if (i < 0) begin
      fail("request for an unknown line");
      return;
    end
    if (q[REQ_GRAN_LSB] != GRAN_WORD) fail("GPU request not word-granular");
    if (m == 0 || q[REQ_WMASK_LSB+:32] != 32'(m)) fail("request mask empty or out of range");
    h.op = q[REQ_OP_LSB+:3];
    h.txn = q[REQ_TXN_LSB+:8];
    h.mask = m;
    h.amo = q[REQ_AMO_LSB+:3];
    h.amo_size = q[REQ_AMOSZ_LSB];
    h.seq = -1;
    h.pulled = 0;
    h.trk = 6'($urandom_range(63));
    case (h.op)
      REQ_V: begin
        reqv_count[i]++;
        reqv_txn[i] = h.txn;
      end
      REQ_WT, REQ_WTDATA: begin
        int sq;
        if (wr_order.size() == 0) begin
          fail("write request with no write accepted");
          return;
        end
        sq = wr_order.pop_front();
        h.seq = sq;
        if (acc[sq%256].line != i || acc[sq%256].mask != m)
          fail($sformatf("write %0d: line or mask differs", sq));
        if ((h.op == REQ_WTDATA) != (acc[sq%256].op == GTU_OP_ATOMIC))
          fail("store and atomic swapped");
        if (h.op == REQ_WTDATA && (h.amo != acc[sq%256].amo_op || h.amo_size != acc[sq%256].amo_size))
          fail("atomic operation differs");
        if (h.op == REQ_WT && (h.amo != 0 || h.amo_size != 0)) fail("store with atomic fields");
      end
      default: fail($sformatf("request op %0d from a GPU unit", h.op));
    endcase
    hq[i].push_back(h);
  endtask

  // atomic at the home
  function automatic logic [63:0] amo_apply(input logic [2:0] op, input bit wide,
                                            input logic [63:0] old, input logic [63:0] arg,
                                            input logic [63:0] cmp);
    logic signed [63:0] so = wide ? $signed(old) : $signed({{32{old[31]}}, old[31:0]});
    logic signed [63:0] sa = wide ? $signed(arg) : $signed({{32{arg[31]}}, arg[31:0]});
    logic [63:0] uo = wide ? old : {32'd0, old[31:0]};
    logic [63:0] ua = wide ? arg : {32'd0, arg[31:0]};
    case (op)
      AMO_SWAP: return arg;
      AMO_CAS:  return (uo == (wide ? cmp : {32'd0, cmp[31:0]})) ? arg : old;
      AMO_ADD:  return old + arg;
      AMO_SMIN: return (sa < so) ? arg : old;
      AMO_SMAX: return (sa > so) ? arg : old;
      AMO_UMIN: return (ua < uo) ? arg : old;
      default:  return (ua > uo) ? arg : old;
    endcase
  endfunction

  task automatic apply_write(input int i, input hop_t h);
    acc_t a = acc[h.seq%256];
    for (int k = 0; k < W; k++)
      if (h.mask[k]) begin
        for (int b = 0; b < 4; b++) begin
          if (h.op == REQ_WT && pay_be[i][4*k+b] != a.be[4*k+b])
            fail("payload byte enable differs");
          if ((h.op == REQ_WTDATA || a.be[4*k+b]) && pay_data[i][32*k+8*b+:8] != a.data[32*k+8*b+:8])
            fail($sformatf("line %0d word %0d: payload data differs", i, k));
        end
      end
    if (h.op == REQ_WT) begin
      for (int k = 0; k < W; k++)
      if (h.mask[k]) begin
        logic [31:0] v = mem[i][k];
        for (int b = 0; b < 4; b++) if (pay_be[i][4*k+b]) v[8*b+:8] = pay_data[i][32*k+8*b+:8];
        mem_write(i, k, v);
      end
      applied_t[h.seq] = write_point();
      if (delay_wt > 0) begin
        held_t x;
        x.release_at = now + delay_wt;
        x.is_rsp = 1;
        x.flit = DAT_W'(mk_rsp(RSP_RSPWT, i, h.txn, h.trk));
        held.push_back(x);
      end else begin
        rsp_q.push_back(mk_rsp(RSP_RSPWT, i, h.txn, h.trk));
      end
    end else begin
      int k = 0;
      logic [63:0] old, arg, cmp, nw;
      logic [TU_LINE_W-1:0] line = '0;

      // every byte of the named word or pair and, for CAS, of the compare lanes
      for (int n = 0; n < W; n++)
      if ((h.mask[n] || (h.amo == AMO_CAS && h.mask[n^4])) && pay_be[i][4*n+:4] != 4'hF)
        fail($sformatf(
             "line %0d: atomic op %0d payload be %h on word %0d, %s",
             i,
             h.amo,
             pay_be[i][4*n+:4],
             n,
             h.mask[n] ? "a named word" : "a compare lane"
             ));
      if (h.amo == AMO_CAS) events[EV_CAS_LANES]++;

      while (!h.mask[k]) k++;
      old = {mem[i][k+1<W?k+1 : k], mem[i][k]};
      arg = {pay_data[i][32*(k+1<W?k+1 : k)+:32], pay_data[i][32*k+:32]};
      cmp = {pay_data[i][32*((k^4)+1<W?(k^4)+1 : (k^4))+:32], pay_data[i][32*(k^4)+:32]};
      if (!h.amo_size) old[63:32] = 0;
      nw = amo_apply(h.amo, h.amo_size, old, arg, cmp);
      if (h.amo == AMO_CAS && nw != old) events[EV_CAS_OK]++;
      if (h.amo_size) events[EV_ATOMIC64]++;
      mem_write(i, k, nw[31:0]);
      if (h.amo_size) mem_write(i, k + 1, nw[63:32]);
      applied_t[h.seq] = write_point();
      amo_old[h.seq]   = old;
      line[32*k+:32]   = old[31:0];
      if (h.amo_size) line[32*(k+1)+:32] = old[63:32];
      dat_q.push_back(mk_dat(DAT_RSPWTDATA, i, h.txn, k / 8, h.mask, 1, line));
    end
  endtask

  task automatic serve_line(input int i);
    hop_t h;
    if (hq[i].size() == 0 || hop_busy[i]) return;
    h = hq[i][0];
    if (h.op == REQ_V) begin
      logic [TU_LINE_W-1:0] line = mem_line(i);
      int last = 0;
      longint rel = (hold_reqv && i == hold_reqv_line) ? 64'h7fff_ffff_ffff_ffff : now + $urandom_range(
          20
      );
      for (int c = 0; c < C; c++) if (h.mask[c*8+:8] != 0) last = c;
      for (int c = 0; c < C; c++)
      if (h.mask[c*8+:8] != 0) begin
        held_t x;
        x.flit = mk_dat(DAT_RSPV, i, h.txn, c, h.mask, c == last, line);
        x.is_rsp = 0;
        // flits of one response leave together and in order
        x.release_at = rel;
        held.push_back(x);
      end
      void'(hq[i].pop_front());
    end else if (!h.pulled) begin
      hq[i][0].pulled = 1;
      hop_busy[i] = 1;
      pay_got[i] = '0;
      rsp_q.push_back(mk_rsp(RSP_PULL, i, h.txn, h.trk));
    end
  endtask

  task automatic recv_dat(input logic [DAT_W-1:0] d);
    int i = -1;
    int c = int'(d[DAT_CHUNK_LSB+:2]);
    logic [7:0] wv = d[DAT_WVAL_LSB+:8];
    if (d[DAT_OP_LSB+:3] != DAT_PAYLOAD) begin
      fail("GPU unit sent DAT other than a payload");
      return;
    end
    for (int n = 0; n < NL; n++)
      if (hop_busy[n] && hq[n].size() > 0 && hq[n][0].trk == d[DAT_TRK_LSB+:6] && hq[n][0].txn == d[DAT_TXN_LSB+:8])
        i = n;
    if (i < 0) begin
      fail("payload for no pulled request");
      return;
    end
    if (d[DAT_SLICE_LSB+:4] != home_of(i)) fail("payload with wrong slice");
    if (wv != hq[i][0].mask[c*8+:8]) fail("payload word valid differs from the request");
    if (pay_got[i][c*8+:8] != 0) fail("payload chunk twice");
    pay_got[i][c*8+:8] = wv;
    pay_data[i][c*256+:256] = d[DAT_DATA_LSB+:256];
    pay_be[i][c*32+:32] = d[DAT_BE_LSB+:32];
    if (d[DAT_POISON_LSB+:4] != 0) fail("GPU payload with poison set");
    if (d[DAT_LAST_LSB] != (pay_got[i] == hq[i][0].mask)) fail("payload last flag misplaced");
    if (d[DAT_LAST_LSB]) begin
      apply_write(i, hq[i][0]);
      void'(hq[i].pop_front());
      hop_busy[i] = 0;
    end
  endtask

  task automatic recv_rsp(input logic [RSP_W-1:0] r);
    logic [3:0] op = r[RSP_OP_LSB+:4];
    if (!fwd_phase || fwd_trk_exp.size() == 0) begin
      fail("unexpected RSP from the GPU unit");
      return;
    end
    if (r[RSP_TRK_LSB+:6] != fwd_trk_exp[0]) fail("forward answer with the wrong tracker");
    if (op != ((fwd_op_exp[0] == FWD_INV) ? RSP_INVACK : RSP_NOTOWNER))
      fail("forward answered with the wrong op");
    if (r[RSP_CLIENT_LSB+:5] != 5'(CLIENT_ID)) fail("forward answer with the wrong client");
    if (op == RSP_INVACK && r[RSP_WMASK_LSB+:32] != 32'd0) fail("InvAck with a non-zero wmask");
    void'(fwd_trk_exp.pop_front());
    void'(fwd_op_exp.pop_front());
    events[EV_FWD]++;
  endtask

  // ---------------------------------------------------------------------------
  // L1 model
  // ---------------------------------------------------------------------------

  bit areq_v;
  int next_id = 0;
  int acc_out = 0;
  int writes_out  [$];

  task automatic l1_issue(input logic [2:0] op, input int i, input logic [W-1:0] mask);
    acc_t a;
    int   id;
    // the 8-bit L1 id wraps, the sequence number never does
    id = next_id % 256;
    a.seq = next_id;
    next_id++;
    a.valid = 1;
    a.op = op;
    a.line = i;
    a.mask = mask;
    a.data = '0;
    a.be = '0;
    for (int k = 0; k < W; k++) begin
      a.data[32*k+:32] = $urandom;
      for (int b = 0; b < 4; b++) a.be[4*k+b] = mask[k] && $urandom_range(3) != 0;
    end
    a.amo_op   = (force_amo >= 0) ? 3'(force_amo) : 3'($urandom_range(6));
    a.amo_size = 0;
    if (op == GTU_OP_ATOMIC) begin
      int k = 0;
      while (!mask[k]) k++;
      a.amo_size = mask[k+1<W?k+1 : k] && (k % 2 == 0) && (k + 1 < W);
      // a compare value equal to the home copy lets CAS succeed now and then
      if (a.amo_op == AMO_CAS && $urandom_range(1)) begin
        a.data[32*(k^4)+:32] = mem[i][k];
        if (a.amo_size) a.data[32*((k^4)+1)+:32] = mem[i][k+1];
      end
    end
    acc[id] = a;
    areq_v  = 1;
    l1_acc_op <= op;
    l1_acc_laddr <= line_addr(i);
    l1_acc_wmask <= mask;
    l1_acc_be <= a.be;
    l1_acc_data <= a.data;
    l1_acc_amo_op <= a.amo_op;
    l1_acc_amo_size <= a.amo_size;
    l1_acc_id <= 8'(id);
  endtask

  function automatic logic [W-1:0] rand_mask(input int kind);
    int k = $urandom_range(W - 1);
    logic [W-1:0] m = '0;
    case (kind)
      0: m[k] = 1'b1;
      1: m = W'(32'h0000_000F) << (4 * $urandom_range(W / 4 - 1));
      2: m = W'({$urandom, $urandom});
      default: m = '1;
    endcase
    if (m == 0) m[k] = 1'b1;
    return m;
  endfunction

  task automatic l1_random();
    int i = $urandom_range(NL - 1);
    int r = $urandom_range(99);
    logic [W-1:0] m;
    if (r < 50) begin
      m = rand_mask($urandom_range(3));
      begin
        bit hit = !acq_pending;
        for (int k = 0; k < W; k++) if (m[k] && !lv[i][k]) hit = 0;
        if (hit) begin
          // a hit is served by the L1 itself and checked like any load
          for (int k = 0; k < W; k++)
          if (m[k]) begin
            longint lb;
            if (!lb_of(i, k, last_acq_t, last_store_seq[i][k], lb))
              fail($sformatf("line %0d word %0d: L1 copy predates an own store", i, k));
            else if (!fresh(i, k, lval[i][k], lb))
              fail($sformatf("line %0d word %0d: stale L1 copy %h", i, k, lval[i][k]));
          end
          events[EV_HIT]++;
          return;
        end
      end
      l1_issue(GTU_OP_LOAD, i, m);
    end else if (r < 75) begin
      l1_issue(GTU_OP_STORE, i, rand_mask($urandom_range(2)));
    end else if (r < 87) begin
      int k = $urandom_range(W - 1);
      m = '0;
      m[k] = 1'b1;
      if (k % 2 == 0 && $urandom_range(1)) m[k+1] = 1'b1;
      l1_issue(GTU_OP_ATOMIC, i, m);
    end else if (r < 94) begin
      l1_issue(GTU_OP_ACQUIRE, i, $urandom_range(1) ? rand_mask(0) : '0);
    end else begin
      l1_issue(GTU_OP_RELEASE, i, '0);
    end
  endtask

  task automatic l1_accepted();
    int id = int'(l1_acc_id);
    acc[id].accept_t = now;
    acc[id].lb_acq   = last_acq_t;
    acc[id].saw_inv  = 0;
    for (int k = 0; k < W; k++) acc[id].lb_seq[k] = last_store_seq[acc[id].line][k];
    acc_out++;
    case (acc[id].op)
      GTU_OP_STORE, GTU_OP_ATOMIC: begin
        wr_order.push_back(acc[id].seq);
        writes_out.push_back(id);
        for (int k = 0; k < W; k++)
        if (acc[id].mask[k]) begin
          last_store_seq[acc[id].line][k] = acc[id].seq;
          lv[acc[id].line][k] = 0;
        end
      end
      GTU_OP_ACQUIRE: begin
        acq_pending = 1;
        acq_inv_seen = 0;
        last_acq_t = cycle_end();
        acc[id].lb_acq = cycle_end();
      end
      default: ;
    endcase
    areq_v = 0;
  endtask

  logic [W-1:0] rsp_wmask_seen[256];

  task automatic l1_response();
    int   id = int'(l1_rsp_id);
    acc_t a = acc[id];
    rsp_wmask_seen[id] = l1_rsp_wmask;
    if (!a.valid) begin
      fail($sformatf("response for id %0d not in flight", id));
      return;
    end
    if (l1_rsp_op != a.op)
      fail($sformatf("id %0d: response op %0d for access op %0d", id, l1_rsp_op, a.op));
    if (l1_rsp_err) fail($sformatf("id %0d: unexpected error", id));
    if (l1_rsp_poison != (a.line == pois_line && (gran_of(a.mask) & pois_gran) != 0))
      fail($sformatf("id %0d: poison %0d on line %0d", id, l1_rsp_poison, a.line));
    if (l1_rsp_poison && l1_rsp_install) fail($sformatf("id %0d: poisoned data installed", id));
    if (l1_rsp_poison) events[(a.op==GTU_OP_ATOMIC)?EV_POIS_AMO : EV_POIS_LOAD]++;
    acc[id].valid = 0;
    acc_out--;
    case (a.op)
      GTU_OP_LOAD, GTU_OP_ACQUIRE: begin
        if (a.op == GTU_OP_ACQUIRE) begin
          acq_pending = 0;
          if (!acq_inv_seen) fail("acquire answered before the L1 was invalidated");
          if (l1_rsp_install) fail("acquire data installed");
          foreach (writes_out[n])
          if (acc[writes_out[n]].op == GTU_OP_ATOMIC)
            fail("acquire answered with an atomic in flight");
        end
        if ((l1_rsp_wmask & a.mask) != a.mask)
          fail($sformatf("id %0d: response does not cover the load", id));
        for (int k = 0; k < W; k++)
        if (a.mask[k]) begin
          longint lb;
          if (!lb_of(a.line, k, a.lb_acq, a.lb_seq[k], lb))
            fail($sformatf("id %0d word %0d: load served before an earlier store", id, k));
          else if (!fresh(a.line, k, l1_rsp_data[32*k+:32], lb))
            fail($sformatf(
                 "id %0d line %0d word %0d: stale value %h", id, a.line, k, l1_rsp_data[32*k+:32]));
        end
        if (l1_rsp_install)
          for (int k = 0; k < W; k++)
          if (l1_rsp_wmask[k]) begin
            lv[a.line][k]   = 1;
            lval[a.line][k] = l1_rsp_data[32*k+:32];
          end
      end
      GTU_OP_ATOMIC: begin
        int k = 0;
        while (!a.mask[k]) k++;
        if (!amo_old.exists(a.seq)) fail("atomic answered before it was performed");
        else if (l1_rsp_data[32*k+:32] != amo_old[a.seq][31:0] || (a.amo_size && l1_rsp_data[32*(k+1)+:32] != amo_old[a.seq][63:32]))
          fail($sformatf("id %0d: atomic old value differs", id));
        writes_out = writes_out.find(x) with (x != id);
      end
      GTU_OP_STORE: begin
        if (!applied_t.exists(a.seq)) fail("store acknowledged before it was performed");
        writes_out = writes_out.find(x) with (x != id);
      end
      default: begin
        if (writes_out.size() > 0) fail("release answered with a store or atomic in flight");
        if (delay_wt > 0) events[EV_RELEASE_WAIT]++;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  task automatic reset_models();
    for (int i = 0; i < NL; i++) begin
      hq[i].delete();
      hop_busy[i] = 0;
      for (int k = 0; k < W; k++) begin
        lv[i][k] = 0;
        last_store_seq[i][k] = -1;
      end
    end
    for (int n = 0; n < 256; n++) acc[n].valid = 0;
    wr_order.delete();
    writes_out.delete();
    held.delete();
    fwd_q.delete();
    rsp_q.delete();
    dat_q.delete();
    fwd_trk_exp.delete();
    fwd_op_exp.delete();
    acc_out = 0;
    areq_v = 0;
    acq_pending = 0;
    tu_crd_fwd = 0;
    tu_crd_rsp = 0;
    tu_crd_dat = 0;
    home_out_gen = 0;
    home_out_rsp = 0;
    home_out_dat = 0;
    home_owe_gen = 0;
    home_owe_wb = 0;
    home_owe_rsp = 0;
    home_owe_dat = 0;
    link_up_q = 0;
    fwd_open = 0;
    quiesce_phase = 0;
    quiet_seen = 0;
    quiesce_q = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  bit up;
  int pick;

  always @(posedge clk) begin
    now++;
    writes_this_cycle = 0;
    if (!rst_n) begin
      reset_models();
      l1_acc_valid <= 1'b0;
      l1_inv_ready <= 1'b0;
      lnk_req_crd_gen <= 1'b0;
      lnk_req_crd_wb <= 1'b0;
      lnk_rspo_crd <= 1'b0;
      lnk_dato_crd <= 1'b0;
      lnk_fwd_valid <= 1'b0;
      lnk_rspi_valid <= 1'b0;
      lnk_dati_valid <= 1'b0;
      if (lnk_rdy_o || lnk_req_valid || lnk_rspo_valid || lnk_dato_valid || l1_rsp_valid || l1_inv_valid || l1_acc_ready)
        fail("unit active in reset");
    end else begin
      up = lnk_rdy_o && lnk_rdy_i;

      // L1 side: a response takes effect before an invalidate-all
      if (l1_rsp_valid) l1_response();
      if (l1_inv_valid && l1_inv_ready) begin
        for (int i = 0; i < NL; i++) for (int k = 0; k < W; k++) lv[i][k] = 0;
        acq_inv_seen = 1;
      end
      if (l1_acc_valid && l1_acc_ready) l1_accepted();

      // link from the DUT, where a flit taken in the cycle the level fell
      // still arrives one cycle later
      if (!up && !link_up_q && (lnk_req_valid || lnk_rspo_valid || lnk_dato_valid))
        fail("flit sent while the link is down");
      if (!lnk_rdy_o && (lnk_fwd_crd || lnk_rspi_crd || lnk_dati_crd))
        fail("credit returned while lnk_rdy_o is low");
      if (lnk_rspo_valid) fwd_open--;
      if (lnk_req_valid) begin
        if (home_out_gen == 0) fail("request without a credit");
        home_out_gen--;
        home_owe_gen++;
        recv_req(lnk_req_flit);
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
      // a sender clears its counters while either level is low
      if (!up) begin
        tu_crd_fwd = 0;
        tu_crd_rsp = 0;
        tu_crd_dat = 0;
      end
      if (up && !link_up_q) begin
        home_out_gen = 0;
        home_out_rsp = 0;
        home_out_dat = 0;
        home_owe_gen = HOME_GEN;
        home_owe_wb  = 2;
        home_owe_rsp = HOME_RSP;
        home_owe_dat = HOME_DAT;
      end
      link_up_q = up;

      // Quiesce phase A: after the first cycle no L1 access is taken, and
      // FWD credits flow as usual. The level falls only with no request
      // outstanding, stays low at least 3 cycles, and rises again with no FWD
      // credit returned (phase B). Quiet rises no earlier than 4 cycles after
      // the rise, with every forward answered and no access or request
      // outstanding, and stays high until quiesce falls.
      if (gtu_quiesce) begin
        if (quiesce_phase != 0 && l1_acc_valid && l1_acc_ready)
          fail("L1 access taken while quiesce is high");
        case (quiesce_phase)
          0: quiesce_phase = 1;
          1: begin
            if (lnk_fwd_crd) fwd_crd_phase_a++;
            if (!lnk_rdy_o) begin
              automatic bit busy;
              busy = held.size() > 0 || rsp_q.size() > 0 || dat_q.size() > 0;
              busy |= lnk_req_valid || lnk_rspi_valid || lnk_dati_valid;
              for (int i = 0; i < NL; i++) busy |= (hq[i].size() > 0);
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
          end
          default: ;
        endcase
        if (gtu_quiet) begin
          automatic
          bit
          open = !up || quiesce_phase != 3 || quiesce_count < 4 || fwd_open != 0 || acc_out != 0;
          for (int i = 0; i < NL; i++) open |= (hq[i].size() > 0);
          if (open)
            fail($sformatf(
                 "gtu_quiet high with work left: up %0d phase %0d rise %0d forwards %0d accesses %0d",
                 up,
                 quiesce_phase,
                 quiesce_count,
                 fwd_open,
                 acc_out
                 ));
          quiet_seen = 1;
        end else if (quiet_seen) begin
          fail("gtu_quiet fell while quiesce is high");
          quiet_seen = 0;
        end
      end else begin
        quiesce_phase = 0;
        quiet_seen = 0;
        if (gtu_quiet && !quiesce_q) fail("gtu_quiet high without quiesce");
      end
      quiesce_q = gtu_quiesce;

      // home work
      if ($urandom_range(99) >= stall_pct) begin
        pick = $urandom_range(NL - 1);
        serve_line(pick);
      end
      if (phantom_en && $urandom_range(99) < 3) begin
        pick = $urandom_range(NL - 1);
        mem_write(pick, $urandom_range(W - 1), $urandom);
      end
      foreach (held[h])
      if (held[h].release_at <= now || (release_held && !held[h].is_rsp)) begin
        if (held[h].is_rsp) rsp_q.push_back(RSP_W'(held[h].flit));
        else dat_q.push_back(held[h].flit);
      end
      held = held.find(h) with (!(h.release_at <= now || (release_held && !h.is_rsp)));

      if (random_l1 && (now % 2500) == 0) stall_pct = 90;
      if ((now % 2500) == 300) stall_pct = 20;

      // home to DUT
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

      // home credits
      lnk_req_crd_gen <= 1'b0;
      lnk_req_crd_wb  <= 1'b0;
      lnk_rspo_crd    <= 1'b0;
      lnk_dato_crd    <= 1'b0;
      if (up && home_owe_gen > 0 && $urandom_range(99) >= stall_pct) begin
        lnk_req_crd_gen <= 1'b1;
        home_owe_gen--;
        home_out_gen++;
      end
      if (up && home_owe_wb > 0) begin
        lnk_req_crd_wb <= 1'b1;
        home_owe_wb--;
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

      // L1 issue
      l1_inv_ready <= ($urandom_range(99) >= stall_pct);
      if (!areq_v && random_l1 && $urandom_range(99) < 40) l1_random();
      l1_acc_valid <= areq_v;

      if (gtu_proto_err && !fwd_phase && !expect_proto)
        fail("protocol error flagged without a forward or a dropped flit");
      if (dut.merge_hit && dut.acc_take && dut.acc_load) events[EV_MERGE]++;
      if (dut.acc_take && dut.acc_write && dut.line_hit != 0) events[EV_STORE_MARK]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // issue one access from the sequence and wait for it to be taken
  task automatic issue(input logic [2:0] op, input int i, input logic [W-1:0] mask, output int id);
    int t = 0;
    while (areq_v) @(posedge clk);
    id = next_id % 256;
    l1_issue(op, i, mask);
    while (areq_v && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 2000) fail($sformatf("access op %0d never taken", op));
  endtask

  task automatic wait_done(input int id);
    int t = 0;
    while (acc[id].valid && t < 3000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 3000) fail($sformatf("access %0d never answered", id));
  endtask

  task automatic settle();
    int t = 0;
    bit busy = 1;
    while (busy && t < 6000) begin
      @(posedge clk);
      t++;
      busy = areq_v || acc_out > 0 || held.size() > 0 || rsp_q.size() > 0 || dat_q.size() > 0 || fwd_q.size() > 0;
      for (int i = 0; i < NL; i++) busy |= (hq[i].size() > 0);
    end
    if (busy) fail($sformatf("traffic did not drain: %0d accesses in flight", acc_out));
  endtask

  // waits for the next ReqV of line i at the home
  task automatic wait_reqv(input int i, input int n0);
    int t = 0;
    while (reqv_count[i] == n0 && t < 2000) begin
      @(posedge clk);
      t++;
    end
    if (reqv_count[i] == n0) fail($sformatf("line %0d: no ReqV sent", i));
  endtask

  // Reset the unit and present a load in the first cycle after the reset.
  // rst_n is released at the falling edge, so the load is valid at the first
  // rising edge the unit sees out of reset.
  task automatic reset_then_load(input int len, input int i, input logic [W-1:0] mask);
    int id;
    rst_n <= 1'b0;
    cycles(len);
    @(negedge clk);
    rst_n = 1'b1;
    gtu_quiesce = 1'b0;
    id = next_id % 256;
    l1_issue(GTU_OP_LOAD, i, mask);
    l1_acc_valid = 1'b1;
    for (int t = 0; t < 2000 && areq_v; t++) @(posedge clk);
    if (areq_v) fail("load after the reset never taken");
    wait_done(id);
  endtask

  // Quiesce with forwards and Inv arriving around the rise of quiesce, a
  // load whose RspV is held, a store, and an access presented while
  // quiesce is high. Quiesce rises off cycles after the first forward is
  // sent. Two more Inv come while the held RspV keeps the unit in phase A,
  // and are answered with their FWD credits returned before the level falls. Once quiet, the unit is reset alone, or quiesce falls and the
  // unit resumes.
  task automatic quiesce_case(input int off, input bit with_reset);
    int t = 0;
    int id0, id1, id2;
    int crd;
    int save_stall = stall_pct;
    settle();
    stall_pct = 0;
    fwd_phase = 1;
    hold_reqv = 1;
    hold_reqv_line = 1;
    issue(GTU_OP_LOAD, 1, W'(32'h0000_00F0), id0);
    issue(GTU_OP_STORE, 2, W'(32'h0000_0006), id1);
    for (int n = 0; n < 5; n++) begin
      logic [FWD_W-1:0] f = '0;
      logic [2:0] op = (n % 2) ? FWD_INV : 3'(n % 5);
      f[FWD_OP_LSB+:3] = op;
      f[FWD_DST_LSB+:5] = 5'(CLIENT_ID);
      f[FWD_SLICE_LSB+:4] = home_of(n);
      f[FWD_LADDR_LSB+:MSG_LADDR_W] = MSG_LADDR_W'(line_addr(n));
      f[FWD_WMASK_LSB+:32] = (op == FWD_INV) ? 32'({W{1'b1}}) : 32'h1;
      f[FWD_TRK_LSB+:6] = 6'(20 + n);
      fwd_q.push_back(f);
      fwd_trk_exp.push_back(6'(20 + n));
      fwd_op_exp.push_back(op);
    end
    while (!lnk_fwd_valid && t < 200) begin
      @(negedge clk);
      t++;
    end
    repeat (off) @(negedge clk);
    gtu_quiesce = 1'b1;
    l1_issue(GTU_OP_LOAD, 4, W'(32'h0000_0001));
    id2 = (next_id - 1) % 256;
    cycles(2);
    crd = fwd_crd_phase_a;
    for (int n = 0; n < 2; n++) begin
      logic [FWD_W-1:0] f = '0;
      f[FWD_OP_LSB+:3] = FWD_INV;
      f[FWD_DST_LSB+:5] = 5'(CLIENT_ID);
      f[FWD_SLICE_LSB+:4] = home_of(5 + n);
      f[FWD_LADDR_LSB+:MSG_LADDR_W] = MSG_LADDR_W'(line_addr(5 + n));
      f[FWD_WMASK_LSB+:32] = 32'({W{1'b1}});
      f[FWD_TRK_LSB+:6] = 6'(30 + n);
      fwd_q.push_back(f);
      fwd_trk_exp.push_back(6'(30 + n));
      fwd_op_exp.push_back(FWD_INV);
    end
    cycles(60);
    if (quiesce_phase != 1) fail("lnk_rdy_o fell while a ReqV was held at the home");
    if (fwd_q.size() != 0 || fwd_open != 0 || fwd_trk_exp.size() != 0)
      fail("forwards of phase A not answered while the ReqV was held");
    if (fwd_crd_phase_a < crd + 2)
      fail($sformatf(
           "%0d FWD credits returned in phase A, expected at least 2", fwd_crd_phase_a - crd));
    release_held = 1;
    t = 0;
    while (!gtu_quiet && t < 3000) begin
      @(negedge clk);
      t++;
    end
    release_held = 0;
    hold_reqv = 0;
    hold_reqv_line = -1;
    if (!gtu_quiet) fail($sformatf("gtu_quiet low %0d cycles after quiesce", t));
    cycles(20);
    if (!areq_v) fail("L1 access taken while quiesce is high");
    if (acc[id0].valid || acc[id1].valid)
      fail("access taken before quiesce not answered before quiet");
    events[with_reset?EV_QUIESCE_RESET : EV_QUIESCE_RESUME]++;
    stall_pct = save_stall;
    if (with_reset) begin
      reset_then_load(3 + off, 3, W'(32'h0000_0100));
    end else begin
      @(negedge clk);
      gtu_quiesce = 1'b0;
      wait_done(id2);
    end
    settle();
    if (fwd_trk_exp.size() != 0 && !with_reset) fail("forwards left unanswered after quiesce fell");
    fwd_trk_exp.delete();
    fwd_op_exp.delete();
    cycles(20);
    if (tu_crd_fwd != FWD_DEPTH || tu_crd_rsp != RSP_DEPTH || tu_crd_dat != DAT_DEPTH)
      fail($sformatf(
           "credits after quiesce: fwd %0d rsp %0d dat %0d", tu_crd_fwd, tu_crd_rsp, tu_crd_dat));
    // the forwards set the sticky error, which only a reset clears
    reset_then_load(4, 0, W'(32'h0000_0001));
    fwd_phase = 0;
  endtask

  // A home flit that the unit must drop arrives while a load of words 0 and
  // 1 of line i waits for its RspV: a RspErr routed to another unit, or a
  // RspV flit of a chunk that holds no word of the load.
  localparam DROP_MISROUTED_ERR = 0;
  localparam DROP_CHUNK_RANGE = 1;

  task automatic drop_case(input int kind, input int i);
    int id, n0, t;
    logic [RSP_W-1:0] r;
    logic [DAT_W-1:0] d;
    logic [TU_LINE_W-1:0] junk;
    settle();
    expect_proto = 1;
    hold_reqv = 1;
    hold_reqv_line = i;
    n0 = reqv_count[i];
    issue(GTU_OP_LOAD, i, W'(32'h0000_0003), id);
    wait_reqv(i, n0);
    if (kind == DROP_MISROUTED_ERR) begin
      r = mk_rsp(RSP_ERR, i, reqv_txn[i], 6'd0);
      r[RSP_ERR_LSB+:4] = ERR_PROTOCOL;
      r[RSP_CLIENT_LSB+:5] = 5'(CLIENT_ID + 1);
      rsp_q.push_back(r);
    end else begin
      for (int k = 0; k < W; k++) junk[32*k+:32] = ~mem[i][k];
      d = mk_dat(DAT_RSPV, i, reqv_txn[i], 1, W'(1) << 15, 1, junk);
      dat_q.push_back(d);
    end
    t = 0;
    while (!gtu_proto_err && t < 300) begin
      @(posedge clk);
      t++;
    end
    cycles(40);
    if (!gtu_proto_err) fail($sformatf("dropped flit %0d did not set gtu_proto_err", kind));
    if (!acc[id].valid) fail($sformatf("load answered by flit %0d, which must be dropped", kind));
    release_held = 1;
    wait_done(id);
    release_held = 0;
    hold_reqv = 0;
    hold_reqv_line = -1;
    if ((rsp_wmask_seen[id] & ~W'(32'h0000_0003)) != 0)
      fail($sformatf(
           "load answered with words %h that no RspV flit for it carried", rsp_wmask_seen[id]));
    settle();
    events[EV_DROP]++;
    reset_then_load(5, i, W'(32'h0000_0001));
    expect_proto = 0;
    if (gtu_proto_err) fail("gtu_proto_err still set after the reset");
  endtask

  // stimulus seed, +seed=n
  int seed = 1;

  initial begin
    int unused_seed;
    int id0, id1, id2, id3, n0;
    void'($value$plusargs("seed=%d", seed));
    unused_seed = $urandom(seed);
    for (int i = 0; i < NL; i++) begin
      reqv_count[i] = 0;
      for (int k = 0; k < W; k++) begin
        mem[i][k] = $urandom;
        hist_val[i][k].push_back(mem[i][k]);
        hist_t[i][k].push_back(0);
      end
    end
    lnk_rdy_i = 1'b0;
    l1_acc_valid = 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    cycles(3);
    lnk_rdy_i = 1'b1;
    cycles(10);

    // load outstanding across an acquire: its data serves the waiting loads
    // and is not installed, and a later load is not merged with it
    hold_reqv = 1;
    hold_reqv_line = 0;
    issue(GTU_OP_LOAD, 0, W'(32'h0000_00FF), id0);
    issue(GTU_OP_LOAD, 0, W'(32'h0000_0003), id1);
    cycles(60);
    for (int k = 0; k < 8; k++) mem_write(0, k, $urandom);
    issue(GTU_OP_ACQUIRE, 1, '0, id2);
    wait_done(id2);
    n0 = reqv_count[0];
    hold_reqv = 0;
    issue(GTU_OP_LOAD, 0, W'(32'h0000_0003), id3);
    wait_done(id3);
    if (reqv_count[0] == n0) fail("load after an acquire merged with an older miss");
    else events[EV_NO_MERGE]++;
    release_held = 1;
    wait_done(id0);
    wait_done(id1);
    release_held = 0;
    events[EV_STALE]++;
    settle();
    for (int k = 0; k < 8; k++)
    if (lv[0][k] && lval[0][k] != mem[0][k]) fail("stale line installed after the acquire");

    // release waits for every earlier store and atomic
    delay_wt = 150;
    issue(GTU_OP_STORE, 2, W'(32'h0000_0010), id0);
    issue(GTU_OP_ATOMIC, 2, W'(32'h0000_0001), id1);
    issue(GTU_OP_RELEASE, 2, '0, id2);
    wait_done(id2);
    delay_wt = 0;
    settle();

    // acquire with its own load
    issue(GTU_OP_STORE, 3, W'(32'h0000_0F00), id0);
    issue(GTU_OP_ACQUIRE, 3, W'(32'h0000_0100), id1);
    settle();

    // a poisoned granule in RspV or RspWT+data reaches the L1 as poison, and
    // the load data is not installed; a load of clean granules is installed
    pois_line = 5;
    pois_gran = TU_GRANULES'(2);
    issue(GTU_OP_LOAD, 5, W'(32'h0000_000C), id0);
    wait_done(id0);
    issue(GTU_OP_LOAD, 5, W'(32'h0000_0030), id1);
    wait_done(id1);
    issue(GTU_OP_ATOMIC, 5, W'(32'h0000_0004), id2);
    wait_done(id2);
    settle();
    pois_line = -1;
    if (lv[5][2] || lv[5][3]) fail("poisoned load data installed");
    if (!lv[5][4] || !lv[5][5]) fail("clean load data not installed");

    // CAS of a word, of a pair, and of a pair in the last chunk
    force_amo = AMO_CAS;
    issue(GTU_OP_ATOMIC, 4, W'(32'h0000_0020), id0);
    issue(GTU_OP_ATOMIC, 4, W'(32'h0000_000C), id1);
    issue(GTU_OP_ATOMIC, 4, W'(3) << (W - 4), id2);
    force_amo = -1;
    settle();

    // flits that the unit must drop
    drop_case(DROP_MISROUTED_ERR, 3);
    drop_case(DROP_CHUNK_RANGE, 2);

    // quiesce before a reset alone, and quiesce that falls without one
    for (int k = 0; k < 4; k++) begin
      quiesce_case(k, 1);
      quiesce_case(k, 0);
    end

    // random traffic with other writers
    random_l1  = 1;
    phantom_en = 1;
    cycles(25000);
    random_l1 = 0;
    settle();

    // reset in mid-traffic, then an access in the first cycle after it
    random_l1 = 1;
    cycles(3000);
    random_l1 = 0;
    reset_then_load(5, 4, W'(32'h0000_0001));
    random_l1 = 1;
    cycles(10000);
    random_l1  = 0;
    phantom_en = 0;
    settle();
    cycles(50);
    if (tu_crd_fwd != FWD_DEPTH || tu_crd_rsp != RSP_DEPTH || tu_crd_dat != DAT_DEPTH)
      fail($sformatf(
           "credits not returned: fwd %0d rsp %0d dat %0d", tu_crd_fwd, tu_crd_rsp, tu_crd_dat));

    // forwards, RvkO and Inv: NotOwner or InvAck, and the error flag
    fwd_phase = 1;
    for (int n = 0; n < 12; n++) begin
      logic [FWD_W-1:0] f;
      int i;
      logic [2:0] op;
      f = '0;
      i = $urandom_range(NL - 1);
      op = 3'(n % 6);
      f[FWD_OP_LSB+:3] = op;
      f[FWD_DST_LSB+:5] = 5'(CLIENT_ID);
      f[FWD_SLICE_LSB+:4] = home_of(i);
      f[FWD_LADDR_LSB+:MSG_LADDR_W] = MSG_LADDR_W'(line_addr(i));
      f[FWD_WMASK_LSB+:32] = 32'h1;
      f[FWD_TRK_LSB+:6] = 6'(n);
      fwd_q.push_back(f);
      fwd_trk_exp.push_back(6'(n));
      fwd_op_exp.push_back(op);
    end
    random_l1 = 1;
    cycles(2000);
    random_l1 = 0;
    settle();
    if (fwd_trk_exp.size() != 0) fail("forwards left unanswered");
    if (!gtu_proto_err) fail("protocol error not flagged after forwards");

    for (int e = 0; e < EV_N; e++) begin
      $display("  %-28s %0d", ev_name[e], events[e]);
      if (events[e] == 0) fail($sformatf("case never exercised: %s", ev_name[e]));
    end
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_gpu_tu LINE_BYTES=%0d SEED=%0d", LINE_BYTES, seed);
      $finish;
    end else begin
      $display("FAIL tb_gpu_tu LINE_BYTES=%0d SEED=%0d errors=%0d", LINE_BYTES, seed, errors);
      $fatal(1);
    end
  end

  initial begin
    #400000;
    $display("FAIL tb_gpu_tu timeout");
    $fatal(1);
  end

endmodule
