// ============================================================================
// shn_tb_tests_tu.svh : translation-unit tests, included in shn_tb_tests.svh
// ============================================================================

// The accelerator-only build has neither translation unit.
`ifndef SHN_TB_NO_MESI

// ---------------------------------------------------------------------------
// Link log search
// ---------------------------------------------------------------------------
// L1-side opcodes of the translation units
localparam int TU_RSP_S = 0, TU_RSP_M = 1, TU_RSP_PUT = 2;
localparam int TU_SEEN_RSP = 0, TU_SEEN_SNP = 1, TU_SEEN_OFFER = 3;
localparam int TU_OP_LOAD = 0, TU_OP_STORE = 1, TU_OP_ATOMIC = 2;
localparam int TU_WB_DEPTH = 2;
localparam int FAIR_MESI_DEPTH = 4;
localparam int FAIR_GPU_DEPTH = 2;

int hit_txn, hit_trk, hit_slice, hit_op;
bit [31:0] hit_mask;
longint hit_t;

// a logged flit of client c: sent (to_client 0, classes REQ gen, REQ wb,
// RSP, DAT) or delivered (to_client 1, classes FWD, RSP, DAT)
function automatic bit log_match(int c, int i, bit to_client, int cls, int op, bit la_on,
                                 bit [45:0] la, int txn, int trk, longint t0);
  flit_t f = u_net.log_q[c][i].f;
  int fop, ftxn, ftrk;
  bit [45:0] fla;
  if (u_net.log_q[c][i].to_client != to_client || u_net.log_q[c][i].cls != cls) return 0;
  if (u_net.log_q[c][i].t < t0) return 0;
  fla = 0;
  ftxn = -1;
  ftrk = -1;
  hit_mask = 0;
  if (!to_client && cls <= 1) begin
    fop = int'(f[REQ_OP_LSB+:3]);
    fla = f[REQ_LADDR_LSB+:46];
    ftxn = int'(f[REQ_TXN_LSB+:8]);
    hit_mask = f[REQ_WMASK_LSB+:32];
  end else if (to_client && cls == 0) begin
    fop = int'(f[FWD_OP_LSB+:3]);
    fla = f[FWD_LADDR_LSB+:46];
    ftrk = int'(f[FWD_TRK_LSB+:6]);
    hit_slice = int'(f[FWD_SLICE_LSB+:4]);
    hit_mask = f[FWD_WMASK_LSB+:32];
  end else if ((!to_client && cls == 2) || (to_client && cls == 1)) begin
    fop = int'(f[RSP_OP_LSB+:4]);
    ftxn = int'(f[RSP_TXN_LSB+:8]);
    ftrk = int'(f[RSP_TRK_LSB+:6]);
    hit_mask = f[RSP_WMASK_LSB+:32];
  end else begin
    fop  = int'(f[DAT_OP_LSB+:3]);
    ftxn = int'(f[DAT_TXN_LSB+:8]);
    ftrk = int'(f[DAT_TRK_LSB+:6]);
  end
  if (op >= 0 && fop != op) return 0;
  if (la_on && fla != la) return 0;
  if (txn >= 0 && ftxn != txn) return 0;
  if (trk >= 0 && ftrk != trk) return 0;
  hit_op  = fop;
  hit_txn = ftxn;
  hit_trk = ftrk;
  hit_t   = u_net.log_q[c][i].t;
  return 1;
endfunction

function automatic longint log_find(int c, bit to_client, int cls, int op, bit la_on, bit [45:0] la,
                                    int txn, int trk, longint t0);
  foreach (u_net.log_q[c][i])
  if (log_match(c, i, to_client, cls, op, la_on, la, txn, trk, t0)) return hit_t;
  return -1;
endfunction

function automatic int log_count(int c, bit to_client, int cls, int op, longint t0, longint t1);
  int n = 0;
  foreach (u_net.log_q[c][i])
  if (u_net.log_q[c][i].t <= t1 && log_match(c, i, to_client, cls, op, 0, 0, -1, -1, t0)) n++;
  return n;
endfunction

// first request of client c for a line, other than ReqWB
function automatic longint log_own_req(int c, bit [45:0] la, longint t0);
  longint t = -1;
  foreach (u_net.log_q[c][i]) begin
    if (t < 0 && log_match(c, i, 0, 0, -1, 1, la, -1, -1, t0)) t = hit_t;
  end
  return t;
endfunction

// the answer of client c to the forward on tracker trk of slice s
function automatic longint log_answer(int c, int s, int trk, longint t0);
  foreach (u_net.log_q[c][i]) begin
    if (u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0) continue;
    if (u_net.log_q[c][i].cls == 2) begin
      flit_t f = u_net.log_q[c][i].f;
      if (int'(f[RSP_TRK_LSB +: 6]) == trk && int'(f[RSP_SLICE_LSB +: 4]) == s &&
            f[RSP_OP_LSB +: 4] != RSP_INVACK) begin
        hit_op = int'(f[RSP_OP_LSB+:4]);
        return u_net.log_q[c][i].t;
      end
    end
    if (u_net.log_q[c][i].cls == 3) begin
      flit_t f = u_net.log_q[c][i].f;
      if (f[DAT_OP_LSB +: 3] == DAT_FWDDATA && int'(f[DAT_TRK_LSB +: 6]) == trk &&
            int'(f[DAT_SLICE_LSB +: 4]) == s) begin
        hit_op = 16 + int'(f[DAT_KEEPS_LSB]);
        return u_net.log_q[c][i].t;
      end
    end
  end
  return -1;
endfunction

// L1-side log of MESI client 0
function automatic longint mesi_seen(int kind, int op, bit [45:0] la, longint t0);
  foreach (g_cli[0].g_mesi.u_l1.seen_q[i]) begin
    if (g_cli[0].g_mesi.u_l1.seen_q[i].kind == kind && g_cli[0].g_mesi.u_l1.seen_q[i].laddr == la &&
          g_cli[0].g_mesi.u_l1.seen_q[i].t >= t0 && (op < 0 || int'(g_cli[0].g_mesi.u_l1.seen_q[i].op) == op)) begin
      hit_t = g_cli[0].g_mesi.u_l1.seen_q[i].t;
      hit_op = int'(g_cli[0].g_mesi.u_l1.seen_q[i].op);
      hit_mask = {
        g_cli[0].g_mesi.u_l1.seen_q[i].err,
        g_cli[0].g_mesi.u_l1.seen_q[i].poison,
        g_cli[0].g_mesi.u_l1.seen_q[i].install
      };
      return hit_t;
    end
  end
  return -1;
endfunction

// waits until the search finds a flit; -1 after limit cycles
task automatic wait_fwd_in(int c, bit [45:0] la, longint t0, int limit, output longint t);
  t = -1;
  for (int n = 0; n < limit && t < 0; n++) begin
    @(posedge clk);
    t = log_find(c, 1, 0, -1, 1, la, -1, -1, t0);
  end
endtask

task automatic wait_req_out(int c, int cls, int op, bit [45:0] la, longint t0, int limit,
                            output longint t);
  t = -1;
  for (int n = 0; n < limit && t < 0; n++) begin
    @(posedge clk);
    t = log_find(c, 0, cls, op, 1, la, -1, -1, t0);
  end
endtask

task automatic wait_answer(int c, int s, int trk, longint t0, int limit, output longint t);
  t = -1;
  for (int n = 0; n < limit && t < 0; n++) begin
    @(posedge clk);
    t = log_answer(c, s, trk, t0);
  end
endtask

task automatic wait_rsp_in(int c, int op, int txn, longint t0, int limit, output longint t);
  t = -1;
  for (int n = 0; n < limit && t < 0; n++) begin
    @(posedge clk);
    t = log_find(c, 1, 1, op, 0, 0, txn, -1, t0);
  end
endtask

// a stuck unit ends the test early, so a known hang costs little time
task automatic tu_short_hangs();
  hang_limit = 20000;
endtask

// ---------------------------------------------------------------------------
// test_tu_mesi_orders: arrival orders at the MESI unit for one M line
// ---------------------------------------------------------------------------
// The events are a home forward or RvkO from another client's request, the
// RspWB of the unit's own ReqWB, and a later own request of the line. The
// network holds the writeback REQ class, the RSP class or the DAT class
// toward the unit so that each order happens, and the link log shows it.
localparam int TF_REQV = 0, TF_REQO = 1, TF_REQODATA = 2, TF_REQS = 3, TF_RVKO = 4, TF_RVKO_AMO = 5;
localparam int TF_KINDS = 6;
localparam int TO_FWD_FIRST = 0;  // forward answered by the L1, then PutM
localparam int TO_CROSS = 1;  // ReqWB, forward, answer from the copy, RspWB, own request
localparam int TO_OWN_EARLY = 2;  // ReqWB, own request queued, forward, RspWB
localparam int TO_FWD_OWN = 3;  // ReqWB, forward, own request queued, RspWB
localparam int TO_WB_FIRST = 4;  // ReqWB performed first, RspWB late, other request, own request
localparam int TO_PENDING = 5;  // own GetM pending, forward held until its response
localparam int TO_REMAINDER = 6;  // RvkO of part of the line, forward crossing the remainder ReqWB
localparam int TO_WB_FULL = 7;  // as above on more lines than writeback buffers
localparam int TO_TWO_FWD = 8;  // RvkO, then a second forward before the remainder ReqWB
localparam int TO_TWO_LINES = 9;  // as above while the TAKE waits for a writeback buffer
localparam int TO_FWD_FULL = 10;  // forwards for ReqWB words behind TAKEs that fill the FWD buffer
localparam int TO_THIRD_FWD = 11; // RvkO, a second forward inside the TAKE, a third after the ReqWB
localparam int TO_KINDS = 12;

string tu_order_name[TO_KINDS] = '{
    "forward first",
    "crossing",
    "own request early",
    "own request after forward",
    "writeback first",
    "forward at pending GetM",
    "remainder crossing",
    "remainder, buffers full",
    "two forwards",
    "two forwards, TAKE waits",
    "behind a full FWD buffer",
    "third forward after the ReqWB"
};
string tu_fwd_name[TF_KINDS] = '{"ReqV", "ReqO", "ReqO+data", "ReqS", "RvkO", "RvkO by atomic"};

int tu_order_seen[TO_KINDS][TF_KINDS];

function automatic int tu_fwd_op(int fop);
  case (fop)
    TF_REQV:     return FWD_REQV;
    TF_REQO:     return FWD_REQO;
    TF_REQODATA: return FWD_REQODATA;
    TF_REQS:     return FWD_REQS;
    default:     return FWD_RVKO;
  endcase
endfunction

function automatic void tu_other_request(int a, int fop, bit [45:0] la, bit [31:0] fm);
  case (fop)
    TF_REQV:     rd(a, la, fm);
    TF_REQO: begin
      own(a, la, fm);
      fence(a);
      lwr(a, la, fm);
    end
    TF_REQODATA: ownd(a, la, fm);
    TF_REQS:     share(a, la);
    TF_RVKO:     wr(a, la, fm);
    default: begin
      int w = 0;
      while (!fm[w]) w++;
      amo(a, la, w, AMO_ADD, 0, 64'd1, 64'd0);
    end
  endcase
endfunction

function automatic void tu_own_request(int m, bit [45:0] la, int k);
  if (k % 2) rd(m, la, all_words());
  else wr(m, la, wbit(k % WORDS));
endfunction

bit tu_stuck = 0;

task automatic tu_order_case(int k, int fop, int order);
  int m = mesi_id(0), a = acc_id(0);
  bit [45:0] la = line_at(0, 24 + (k % 8), 2 + k / 8);
  bit [31:0] fm = (fop == TF_REQS) ? all_words() : (fop == TF_RVKO_AMO) ? wbit(
      k % WORDS
  ) : (wbit(
      k % WORDS
  ) | wbit(
      (k + 5) % WORDS
  ));
  longint t0, t_wb, t_fwd, t_ans, t_rspwb, t_own, t_l1own, t_rsp;
  int wb_txn, own_txn;
  bit took;
  string what = $sformatf("%s, forwarded %s, line %0h", tu_order_name[order], tu_fwd_name[fop], la);

  // the unit's L1 holds the line in M
  wr(m, la, all_words());
  wait_idle();
  t0 = longint'(cycle);
  t_wb = -1;
  t_fwd = -1;
  t_ans = -1;
  t_rspwb = -1;
  t_own = -1;
  took = (fop != TF_REQV);

  case (order)
    TO_FWD_FIRST: begin
      bit [31:0] took_mask;
      tu_other_request(a, fop, la, fm);
      wait_fwd_in(m, la, t0, 4000, t_fwd);
      took_mask = hit_mask;
      if (t_fwd >= 0) wait_answer(m, hit_slice, hit_trk, t_fwd, 4000, t_ans);
      cmd_maker::put(m, CMD_EVICT, la, all_words());
      tu_own_request(m, la, k);
      wait_idle();
      checks++;
      if (t_fwd < 0 || t_ans < 0) fail($sformatf("%s: forward or its answer not seen", what));
      // the home takes every word of the line from the unit (section 6.4)
      if (took && t_fwd >= 0) begin
        checks++;
        if (took_mask != all_words())
          fail($sformatf(
               "%s: the home took words %0h of the unit's line, not all of them", what, took_mask));
      end
    end

    TO_CROSS, TO_OWN_EARLY, TO_FWD_OWN, TO_REMAINDER: begin
      u_net.hold_s[0][1] = 1;
      if (order == TO_REMAINDER) begin
        // the unit takes the line for an RvkO of one word and writes the rest back
        wr(acc_id(1), la, wbit((k + 9) % WORDS));
        fm = fm & ~wbit((k + 9) % WORDS);
        if (fop == TF_REQS) fm = all_words() & ~wbit((k + 9) % WORDS);
      end else begin
        cmd_maker::put(m, CMD_EVICT, la, all_words());
      end
      wait_req_out(m, 1, REQ_WB, la, t0, 4000, t_wb);
      wb_txn = hit_txn;
      if (order == TO_OWN_EARLY) begin
        tu_own_request(m, la, k);
        cycles(40);
      end
      tu_other_request(a, fop, la, fm);
      wait_fwd_in(m, la, (order == TO_REMAINDER) ? t_wb : t0, 4000, t_fwd);
      if (order == TO_FWD_OWN) tu_own_request(m, la, k);
      if (t_fwd >= 0) wait_answer(m, hit_slice, hit_trk, t_fwd, 4000, t_ans);
      if (t_ans < 0) tu_stuck = 1;
      u_net.hold_s[0][1] = 0;
      wait_rsp_in(m, RSP_RSPWB, wb_txn, t0, tu_stuck ? 10 : 4000, t_rspwb);
      if (order == TO_CROSS || order == TO_REMAINDER) tu_own_request(m, la, k);
      if (!tu_stuck) wait_idle();
      t_own   = log_own_req(m, la, t_wb);
      // the own request is presented at the L1 port from this cycle
      t_l1own = mesi_seen(TU_SEEN_OFFER, -1, la, t_wb + 1);
      checks++;
      if (t_wb < 0 || t_fwd < 0 || t_fwd < t_wb)
        fail($sformatf("%s: the forward did not reach the unit with its ReqWB outstanding", what));
      else if (t_ans < 0)
        fail($sformatf("%s: forward at cycle %0d crossing the ReqWB never answered", what, t_fwd));
      else if (t_rspwb < 0 || t_rspwb < t_ans)
        fail($sformatf("%s: RspWB not delivered after the answer", what));
      // rule 2: no request naming the line between ReqWB and RspWB
      checks++;
      if (t_own >= 0 && t_rspwb >= 0 && t_own <= t_rspwb)
        fail($sformatf(
             "%s: own request sent at cycle %0d before RspWB at cycle %0d", what, t_own, t_rspwb));
      if (!tu_stuck && t_own < 0) fail($sformatf("%s: own request never sent", what));
      // the own request reached the unit in the intended place
      if (order == TO_OWN_EARLY && t_l1own >= 0 && t_l1own < t_fwd) tu_order_seen[order][fop]++;
      if (order == TO_FWD_OWN && t_l1own >= 0 && t_l1own > t_fwd && (t_rspwb < 0 || t_l1own < t_rspwb))
        tu_order_seen[order][fop]++;
      if ((order == TO_CROSS || order == TO_REMAINDER) && t_ans >= 0 && t_rspwb > t_ans)
        tu_order_seen[order][fop]++;
    end

    TO_WB_FIRST: begin
      // the home performs the ReqWB first and the RspWB waits in the network
      u_net.park_rsp_op[m] = RSP_RSPWB;
      cmd_maker::put(m, CMD_EVICT, la, all_words());
      wait_req_out(m, 1, REQ_WB, la, t0, 4000, t_wb);
      wb_txn = hit_txn;
      for (int n = 0; n < 4000 && u_net.parked[m].size() == 0; n++) @(posedge clk);
      tu_other_request(a, fop, la, fm);
      tu_own_request(m, la, k);
      cycles(200);
      t_own = log_own_req(m, la, t_wb);
      checks++;
      if (t_own >= 0)
        fail($sformatf("%s: own request sent at cycle %0d while RspWB was held", what, t_own));
      if (log_find(m, 1, 0, -1, 1, la, -1, -1, t0) >= 0)
        fail($sformatf("%s: a forward reached the unit after its ReqWB was performed", what));
      u_net.release_parked(m);
      wait_idle();
      t_rspwb = log_find(m, 1, 1, RSP_RSPWB, 0, 0, wb_txn, -1, t0);
      t_own   = log_own_req(m, la, t_wb);
      checks++;
      if (t_own < 0 || t_rspwb < 0 || t_own < t_rspwb)
        fail($sformatf("%s: own request at cycle %0d, RspWB at cycle %0d", what, t_own, t_rspwb));
      else tu_order_seen[order][fop]++;
    end

    TO_PENDING: begin
      // own GetM committed, its RspO+data held, then the other request
      cmd_maker::put(m, CMD_EVICT, la, all_words());
      wait_idle();
      t0 = longint'(cycle);
      u_net.hold_c[m][2] = 1;
      wr(m, la, wbit(k % WORDS));
      wait_req_out(m, 0, REQ_ODATA, la, t0, 4000, t_own);
      own_txn = hit_txn;
      for (
          int n = 0;
          n < 4000 && reqs.exists(rkey(m, own_txn)) && !reqs[rkey(m, own_txn)].committed;
          n++
      )
      @(posedge clk);
      tu_other_request(a, fop, la, fm);
      wait_fwd_in(m, la, t0, 4000, t_fwd);
      if (t_fwd >= 0) begin
        int s = hit_slice, trk = hit_trk;
        cycles(100);
        checks++;
        if (log_answer(m, s, trk, t_fwd) >= 0)
          fail($sformatf("%s: forward answered before the response of the pending GetM", what));
        u_net.hold_c[m][2] = 0;
        wait_answer(m, s, trk, t_fwd, 4000, t_ans);
        t_rsp = log_find(m, 1, 2, DAT_RSPODATA, 0, 0, own_txn, -1, t0);
        checks++;
        if (t_ans < 0) begin
          fail($sformatf("%s: forward never answered", what));
          tu_stuck = 1;
        end else if (t_rsp < 0 || t_ans < t_rsp) begin
          fail($sformatf(
               "%s: forward answered at cycle %0d, GetM response at cycle %0d", what, t_ans, t_rsp
               ));
        end else begin
          tu_order_seen[order][fop]++;
        end
      end else begin
        u_net.hold_c[m][2] = 0;
        fail($sformatf("%s: no forward reached the unit", what));
      end
      if (!tu_stuck) wait_idle();
    end
    TO_WB_FULL: begin
      // every line is taken for an RvkO of one word while the remainder
      // ReqWBs wait in the network, one more line than there are buffers
      bit [45:0] ls[$];
      longint tf[$];
      int sl[$], tr[$];
      int answered = 0;
      ls.push_back(la);
      for (int i = 0; i < TU_WB_DEPTH; i++) ls.push_back(line_at(0, 32 + i, 2 + k));
      for (int i = 1; i < ls.size(); i++) wr(m, ls[i], all_words());
      wait_idle();
      u_net.hold_s[0][1] = 1;
      t0 = longint'(cycle);
      foreach (ls[i]) wr(acc_id(1), ls[i], wbit((k + 9) % WORDS));
      wait_req_out(m, 1, REQ_WB, la, t0, 4000, t_wb);
      cycles(200);
      fm = fm & ~wbit((k + 9) % WORDS);
      if (fop == TF_REQS) fm = all_words() & ~wbit((k + 9) % WORDS);
      foreach (ls[i]) tu_other_request(acc_id(i % NUM_ACC == 1 ? 2 : i % NUM_ACC), fop, ls[i], fm);
      cycles(300);
      foreach (ls[i]) begin
        longint t = -1;
        foreach (u_net.log_q[m][j])
        if (t < 0 && u_net.log_q[m][j].to_client && u_net.log_q[m][j].cls == 0 && u_net.log_q[m][j].t > t_wb &&
                u_net.log_q[m][j].f[FWD_LADDR_LSB +: 46] == ls[i]) begin
          t = u_net.log_q[m][j].t;
          sl.push_back(int'(u_net.log_q[m][j].f[FWD_SLICE_LSB+:4]));
          tr.push_back(int'(u_net.log_q[m][j].f[FWD_TRK_LSB+:6]));
        end
        tf.push_back(t);
      end
      t_fwd = tf[0];
      u_net.hold_s[0][1] = 0;
      for (int n = 0; n < 4000 && answered < sl.size(); n++) begin
        @(posedge clk);
        answered = 0;
        foreach (sl[i]) if (log_answer(m, sl[i], tr[i], t_wb) >= 0) answered++;
      end
      checks++;
      if (sl.size() == 0) begin
        fail($sformatf("%s: no forward crossed a remainder ReqWB", what));
      end else if (answered < sl.size()) begin
        fail($sformatf(
             "%s: %0d of %0d forwards crossing remainder ReqWBs never answered",
             what,
             sl.size() - answered,
             sl.size()
             ));
        tu_stuck = 1;
      end else begin
        tu_order_seen[order][fop]++;
      end
      if (!tu_stuck) begin
        foreach (ls[i]) tu_own_request(m, ls[i], k + i);
        wait_idle();
        foreach (ls[i]) cmd_maker::put(m, CMD_EVICT, ls[i], all_words());
      end
      t_fwd = -1;
    end
    TO_TWO_FWD, TO_TWO_LINES: begin
      bit [45:0] ls[$];
      int sl[$], tr[$];
      longint tf[$];
      int answered = 0, early = 0;
      ls.push_back(la);
      if (order == TO_TWO_LINES) begin
        for (int i = 0; i < TU_WB_DEPTH; i++) ls.push_back(line_at(0, 36 + i, 2 + k));
        for (int i = 1; i < ls.size(); i++) wr(m, ls[i], all_words());
        wait_idle();
        t0 = longint'(cycle);
      end
      // a slow L1 snoop answer keeps the first TAKE open while the second forward arrives
      g_cli[0].g_mesi.u_l1.sna_extra = 80;
      fm = fm & ~wbit((k + 9) % WORDS);
      t0 = longint'(cycle);
      // with every buffer taken by a held PutM, the TAKE for the RvkO waits
      // for a buffer and the second forward arrives behind it
      if (order == TO_TWO_LINES) begin
        u_net.hold_s[0][1] = 1;
        for (int i = 1; i < ls.size(); i++) cmd_maker::put(m, CMD_EVICT, ls[i], all_words());
        for (
            int n = 0;
            n < 4000 && log_count(m, 0, 1, REQ_WB, t0, longint'(cycle)) < TU_WB_DEPTH;
            n++
        )
        @(posedge clk);
      end
      wr(acc_id(1), la, wbit((k + 9) % WORDS));
      for (int n = 0; n < 4000 && log_count(m, 1, 0, -1, t0, longint'(cycle)) < 1; n++)
      @(posedge clk);
      tu_other_request(a, fop, la, fm);
      if (order == TO_TWO_LINES) begin
        for (int n = 0; n < 4000 && log_count(m, 1, 0, -1, t0, longint'(cycle)) < 2; n++)
        @(posedge clk);
        cycles(100);
        u_net.hold_s[0][1] = 0;
      end
      for (int n = 0; n < 4000 && sl.size() < 2; n++) begin
        @(posedge clk);
        sl.delete();
        tr.delete();
        tf.delete();
        foreach (u_net.log_q[m][j]) begin
          if (u_net.log_q[m][j].to_client && u_net.log_q[m][j].cls == 0 && u_net.log_q[m][j].t >= t0) begin
            sl.push_back(int'(u_net.log_q[m][j].f[FWD_SLICE_LSB+:4]));
            tr.push_back(int'(u_net.log_q[m][j].f[FWD_TRK_LSB+:6]));
            tf.push_back(u_net.log_q[m][j].t);
          end
        end
      end
      for (int n = 0; n < 4000 && answered < sl.size(); n++) begin
        @(posedge clk);
        answered = 0;
        foreach (sl[i]) if (log_answer(m, sl[i], tr[i], tf[i]) >= 0) answered++;
      end
      g_cli[0].g_mesi.u_l1.sna_extra = 0;
      // the second forward reached the unit before the remainder ReqWB was
      // sent, and with the buffers taken even before the L1 was snooped
      begin
        longint ts = mesi_seen(TU_SEEN_SNP, -1, la, t0);
        longint tw = log_find(m, 0, 1, REQ_WB, 1, la, -1, -1, t0);
        if (sl.size() >= 2 && (order == TO_TWO_LINES ? (ts >= 0 && tf[1] < ts) : (tw >= 0 && tf[1] < tw)))
          early++;
      end
      checks++;
      if (answered < sl.size() || sl.size() < 2) begin
        fail($sformatf("%s: %0d forwards reached the unit, %0d answered", what, sl.size(), answered
             ));
        tu_stuck = 1;
      end else if (early > 0) begin
        tu_order_seen[order][fop]++;
      end
      if (!tu_stuck) begin
        wait_idle();
        foreach (ls[i]) tu_own_request(m, ls[i], k + i);
        wait_idle();
        foreach (ls[i]) cmd_maker::put(m, CMD_EVICT, ls[i], all_words());
      end
      t_fwd = -1;
    end
    TO_FWD_FULL: begin
      // both buffers hold a PutM whose ReqWB waits in the network, RvkOs of
      // one word take FWD_DEPTH other lines, and only then come forwards
      // for words of the two writebacks
      bit [45:0] ps[$], ts[$];
      int answered = 0, good = 0;
      longint t_last_take;
      ps.push_back(la);
      ps.push_back(line_at(0, 38, 2 + k));
      for (int i = 0; i < FAIR_MESI_DEPTH; i++) ts.push_back(line_at(0, 40 + i, 2 + k));
      wr(m, ps[1], all_words());
      foreach (ts[i]) wr(m, ts[i], all_words());
      wait_idle();
      t0 = longint'(cycle);
      u_net.hold_s[0][1] = 1;
      foreach (ps[i]) cmd_maker::put(m, CMD_EVICT, ps[i], all_words());
      for (int n = 0; n < 4000 && log_count(m, 0, 1, REQ_WB, t0, longint'(cycle)) < 2; n++)
      @(posedge clk);
      foreach (ts[i]) wr(acc_id(1), ts[i], wbit((k + 9) % WORDS));
      for (int n = 0; n < 4000 && log_count(m, 1, 0, -1, t0, longint'(cycle)) < ts.size(); n++)
      @(posedge clk);
      t_last_take = longint'(cycle);
      cycles(50);
      foreach (ps[i]) tu_other_request(i == 0 ? a : acc_id(2), fop, ps[i], fm);
      cycles(200);
      u_net.hold_s[0][1] = 0;
      for (int n = 0; n < 6000 && answered < ps.size() + ts.size(); n++) begin
        @(posedge clk);
        answered = 0;
        foreach (u_net.log_q[m][j])
        if (u_net.log_q[m][j].to_client && u_net.log_q[m][j].cls == 0 && u_net.log_q[m][j].t >= t0 &&
                log_answer(
                m,
                int'(u_net.log_q[m][j].f[FWD_SLICE_LSB+:4]),
                int'(u_net.log_q[m][j].f[FWD_TRK_LSB+:6]),
                u_net.log_q[m][j].t
            ) >= 0)
          answered++;
      end
      // each forward for a writeback word reached the unit after the TAKEs
      // and before its RspWB
      foreach (ps[i]) begin
        longint tw = log_find(m, 0, 1, REQ_WB, 1, ps[i], -1, -1, t0);
        int txn = hit_txn;
        longint tr = (tw >= 0) ? log_find(m, 1, 1, RSP_RSPWB, 0, 0, txn, -1, tw) : -1;
        longint tfp = log_find(m, 1, 0, -1, 1, ps[i], -1, -1, t0);
        if (tfp >= t_last_take && (tr < 0 || tfp < tr)) good++;
      end
      checks++;
      if (answered < ps.size() + ts.size()) begin
        fail($sformatf("%s: %0d of %0d forwards answered", what, answered, ps.size() + ts.size()));
        tu_stuck = 1;
      end else if (good == ps.size()) begin
        tu_order_seen[order][fop]++;
      end
      if (!tu_stuck) begin
        wait_idle();
        foreach (ts[i]) cmd_maker::put(m, CMD_EVICT, ts[i], all_words());
      end
      t_fwd = -1;
    end
    TO_THIRD_FWD: begin
      // the second forward arrives while the L1 answers the TAKE, the third
      // once the remainder ReqWB waits in the network
      int x = (k + 9) % WORDS, y = (k + 12) % WORDS;
      int s1, r1, s2, r2, s3, r3;
      longint t1, t2, t3, t_ans1, t_ans2;
      g_cli[0].g_mesi.u_l1.sna_extra = 80;
      u_net.hold_s[0][1] = 1;
      fm = fm & ~wbit(x) & ~wbit(y);
      if (fop == TF_REQS) fm = all_words() & ~wbit(x) & ~wbit(y);
      // odd cases start with a forwarded ReqO and go on with an atomic
      if (k % 2) begin
        own(acc_id(1), la, wbit(x));
        fence(acc_id(1));
        lwr(acc_id(1), la, wbit(x));
      end else begin
        wr(acc_id(1), la, wbit(x));
      end
      wait_fwd_in(m, la, t0, 4000, t1);
      s1 = hit_slice;
      r1 = hit_trk;
      if (k % 2) amo(acc_id(2), la, y, AMO_ADD, 0, 64'd1, 64'd0);
      else wr(acc_id(2), la, wbit(y));
      wait_fwd_in(m, la, t1 + 1, 4000, t2);
      s2 = hit_slice;
      r2 = hit_trk;
      wait_req_out(m, 1, REQ_WB, la, t0, 4000, t_wb);
      if (t1 >= 0) wait_answer(m, s1, r1, t1, 4000, t_ans1);
      if (t2 >= 0) wait_answer(m, s2, r2, t2, 4000, t_ans2);
      g_cli[0].g_mesi.u_l1.sna_extra = 0;
      tu_other_request(a, fop, la, fm);
      wait_fwd_in(m, la, (t2 >= 0 ? t2 : t0) + 1, 4000, t3);
      s3 = hit_slice;
      r3 = hit_trk;
      if (t3 >= 0) wait_answer(m, s3, r3, t3, 4000, t_ans);
      t_fwd = t3;
      u_net.hold_s[0][1] = 0;
      checks++;
      if (t1 < 0 || t2 < 0 || t3 < 0 || t_wb < 0) begin
        fail($sformatf(
             "%s: forwards at cycles %0d, %0d, %0d and ReqWB at %0d", what, t1, t2, t3, t_wb));
        tu_stuck = 1;
      end else if (t_ans1 < 0 || t_ans2 < 0 || t_ans < 0) begin
        fail($sformatf("%s: forwards answered at cycles %0d, %0d, %0d", what, t_ans1, t_ans2, t_ans
             ));
        tu_stuck = 1;
      end else if (t2 < t_wb && t3 > t_wb) begin
        tu_order_seen[order][fop]++;
      end
      if (!tu_stuck) begin
        wait_idle();
        tu_own_request(m, la, k);
      end
    end
    default: ;
  endcase

  if (order == TO_FWD_FIRST && t_fwd >= 0 && t_ans >= 0) tu_order_seen[order][fop]++;
  // the forward carries the expected opcode; a ReqS to a line the unit owns
  // only in part is revoked, and so is a ReqO or ReqO+data that names only
  // part of the unit's line (section 6.4)
  if (t_fwd >= 0) begin
    int exp_op = (fop == TF_REQS && fm != all_words()) ? FWD_RVKO :
                   ((fop == TF_REQO || fop == TF_REQODATA) && fm != all_words()) ? FWD_RVKO : tu_fwd_op(
        fop
    );
    void'(log_find(m, 1, 0, -1, 1, la, -1, -1, t_fwd));
    checks++;
    if (hit_op != exp_op && order != TO_WB_FIRST)
      fail($sformatf("%s: forward op%0d reached the unit, expected op%0d", what, hit_op, exp_op));
  end
  // the other clients give the line back
  for (int i = 0; i < NUM_ACC; i++) cmd_maker::put(acc_id(i), CMD_FLUSH, 0, 0);
  if (!tu_stuck) wait_idle();
endtask

task automatic test_tu_mesi_orders();
  int k = 0;
  int only_order = -1, only_fwd = -1;
  if (lacks_acc(3)) return;
  tu_short_hangs();
  u_net.log_en[mesi_id(0)] = 1;
  g_cli[0].g_mesi.u_l1.log_en = 1;
  g_cli[0].g_mesi.u_l1.reissue_early = 1;
  void'($value$plusargs("tu_order=%d", only_order));
  void'($value$plusargs("tu_fwd=%d", only_fwd));
  for (int order = 0; order < TO_KINDS && !tu_stuck; order++) begin
    for (int fop = 0; fop < TF_KINDS && !tu_stuck; fop++) begin
      // ReqS acts on the whole line and parks behind the RvkO, so the two never meet at the unit
      if ((order == TO_TWO_FWD || order == TO_TWO_LINES) && fop == TF_REQS)
        tu_order_seen[order][fop] = -1;
      // The home never takes part of a line from the unit (section 6.4), so
      // the orders that start with a partial take cannot occur at the top
      // level. The unit testbench drives them with forwards of its own.
      else if (order >= TO_REMAINDER) tu_order_seen[order][fop] = -1;
      else if ((only_order < 0 || only_order == order) && (only_fwd < 0 || only_fwd == fop))
        tu_order_case(k, fop, order);
      else tu_order_seen[order][fop] = -1;
      k++;
    end
  end
  // every order must have happened for every forward kind
  for (int order = 0; order < TO_KINDS; order++) begin
    for (int fop = 0; fop < TF_KINDS; fop++) begin
      checks++;
      if (tu_order_seen[order][fop] < 0) continue;
      $display("  order %-28s forward %-15s seen %0d", tu_order_name[order], tu_fwd_name[fop],
               tu_order_seen[order][fop]);
      if (tu_order_seen[order][fop] == 0)
        fail($sformatf(
             "order '%s' with forwarded %s did not happen", tu_order_name[order], tu_fwd_name[fop]
             ));
    end
  end
endtask

`SHN_TB_TEST("test_tu_mesi_orders", test_tu_mesi_orders)

// ---------------------------------------------------------------------------
// test_tu_poison_err: poison and RspErr as the L1s see them
// ---------------------------------------------------------------------------
function automatic longint gpu_seen(int op, bit [45:0] la, longint t0);
  foreach (g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i]) begin
    if (g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].laddr == la && g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].t >= t0 &&
          int'(g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].op) == op) begin
      hit_t = g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].t;
      hit_mask = {
        g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].err,
        g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].poison,
        g_cli[NUM_MESI].g_gpu.u_l1.seen_q[i].install
      };
      return hit_t;
    end
  end
  return -1;
endfunction

// err, poison and install bits the L1 saw
task automatic expect_seen(string what, longint t, bit [2:0] want);
  checks++;
  if (t < 0) fail($sformatf("%s: the L1 saw no response", what));
  else if (hit_mask[2:0] != want)
    fail($sformatf(
         "%s: the L1 saw err %0d poison %0d install %0d, expected %0d %0d %0d",
         what,
         hit_mask[2],
         hit_mask[1],
         hit_mask[0],
         want[2],
         want[1],
         want[0]
         ));
endtask

// granule g of a line comes from memory with RUSER set
function automatic void poison_in_memory(bit [45:0] la, int g);
  longint beat = (longint'(la) << beat_shift()) | longint'(g / 4);
  axi_pois[beat] = (axi_pois.exists(beat) ? axi_pois[beat] : 4'h0) | 4'(1 << (g % 4));
  pois_gran[wkey(la, g)] = 1;
endfunction

task automatic test_tu_poison_err();
  int m = mesi_id(0), gp = gpu_id(0), a = acc_id(0);
  bit [45:0] la;
  longint t0, t;
  tu_short_hangs();
  u_net.log_en[m] = 1;
  g_cli[0].g_mesi.u_l1.log_en = 1;
  g_cli[NUM_MESI].g_gpu.u_l1.log_en = 1;

  // MESI GetS and GetM of a line with a poisoned granule
  la = line_at(0, 40, 1);
  poison_in_memory(la, 1);
  t0 = longint'(cycle);
  rd(m, la, all_words());
  wait_idle();
  expect_seen("MESI GetS of a poisoned line", mesi_seen(TU_SEEN_RSP, TU_RSP_S, la, t0), 3'b011);
  checks++;
  if (hit_op != TU_RSP_S) fail("MESI GetS of a poisoned line answered with another opcode");
  t0 = longint'(cycle);
  wr(m, la, wbit(7));
  wait_idle();
  expect_seen("MESI GetM of a poisoned line", mesi_seen(TU_SEEN_RSP, TU_RSP_M, la, t0), 3'b011);

  // the writeback of that line keeps the mark of its granule
  t0 = longint'(cycle);
  cmd_maker::put(m, CMD_EVICT, la, all_words());
  wait_idle();
  expect_dat_poison("MESI writeback of a line installed poisoned", m, 0, DAT_PAYLOAD, t0, 1);
  rd(a, la, all_words());
  wait_idle();

  // MESI GetM and GetS refused with ERR_FILL
  for (int k = 0; k < 2; k++) begin
    la = line_at(0, 41, 1 + k);
    fill_err_line[longint'(la)] = 1;
    g_mem_rerr(0, la, 4'b0001);
    t0 = longint'(cycle);
    if (k == 0) wr(m, la, wbit(0));
    else rd(m, la, all_words());
    wait_idle();
    expect_seen(k == 0 ? "MESI GetM with a fill error" : "MESI GetS with a fill error", mesi_seen(
                TU_SEEN_RSP, -1, la, t0), 3'b100);
    fill_err_line.delete(longint'(la));
    g_mem_rerr(0, la, 4'b0000);
    // the line is usable afterwards
    wr(m, la, wbit(1));
    wait_idle();
    cmd_maker::put(m, CMD_EVICT, la, all_words());
    wait_idle();
  end

  // A PutM whose ReqWB meets a tag parity error. No forward took the line
  // from the writeback copy, so it comes back in M.
  la = line_at(0, 42, 1);
  wr(m, la, all_words());
  wait_idle();
  t0 = longint'(cycle);
  tag_parity(la, 1);
  cmd_maker::put(m, CMD_EVICT, la, all_words());
  wait_idle();
  tag_parity(la, 0);
  expect_seen("MESI PutM answered RspErr", mesi_seen(TU_SEEN_RSP, -1, la, t0), 3'b101);
  checks++;
  if (hit_op != TU_RSP_PUT)
    fail($sformatf("MESI PutM answered RspErr reached the L1 with opcode %0d", hit_op));
  // the line can be taken again
  wr(m, la, wbit(2));
  rd(a, la, all_words());
  wait_idle();

  // GPU store and atomic to a line with a poisoned granule
  la = line_at(0, 43, 1);
  poison_in_memory(la, 2);
  t0 = longint'(cycle);
  wr_be(gp, la, wbit(4), 4'b0011);
  wait_idle();
  expect_seen("GPU byte store into a poisoned granule", gpu_seen(TU_OP_STORE, la, t0), 3'b000);
  t0 = longint'(cycle);
  amo(gp, la, 5, AMO_ADD, 0, 64'd3, 64'd0);
  wait_idle();
  expect_seen("GPU atomic on a poisoned granule", gpu_seen(TU_OP_ATOMIC, la, t0), 3'b010);
  t0 = longint'(cycle);
  amo(gp, la, 0, AMO_ADD, 0, 64'd3, 64'd0);
  wait_idle();
  expect_seen("GPU atomic on a clean granule of that line", gpu_seen(TU_OP_ATOMIC, la, t0), 3'b000);
  t0 = longint'(cycle);
  rd(gp, la, wbit(4) | wbit(0));
  wait_idle();
  t = gpu_seen(TU_OP_LOAD, la, t0);
  checks++;
  if (t < 0 || !hit_mask[1]) fail("GPU load of a poisoned granule returned without poison");
  // a full store of the granule clears it
  wr(gp, la, wbit(4) | wbit(5));
  wait_idle();
  t0 = longint'(cycle);
  cmd_maker::put(gp, CMD_ACQUIRE, 0, 0);
  rd(gp, la, wbit(4));
  wait_idle();
  t = gpu_seen(TU_OP_LOAD, la, t0);
  checks++;
  if (t < 0 || hit_mask[2:1] != 0)
    fail("GPU load after a full store of the granule saw poison or an error");

  // GPU store and atomic refused with ERR_FILL
  for (int k = 0; k < 2; k++) begin
    la = line_at(0, 44, 1 + k);
    fill_err_line[longint'(la)] = 1;
    g_mem_rerr(0, la, 4'b0001);
    t0 = longint'(cycle);
    if (k == 0) wr(gp, la, wbit(3));
    else amo(gp, la, 3, AMO_SWAP, 0, 64'd9, 64'd0);
    wait_idle();
    expect_seen(k == 0 ? "GPU store with a fill error" : "GPU atomic with a fill error", gpu_seen(
                k == 0 ? TU_OP_STORE : TU_OP_ATOMIC, la, t0), 3'b100);
    fill_err_line.delete(longint'(la));
    g_mem_rerr(0, la, 4'b0000);
    wr(gp, la, wbit(3));
    rd(a, la, wbit(3));
    wait_idle();
  end
endtask

`SHN_TB_TEST("test_tu_poison_err", test_tu_poison_err)

// ---------------------------------------------------------------------------
// test_tu_stray_messages: unexpected home messages at both units
// ---------------------------------------------------------------------------
function automatic flit_t tu_fwd(int op, int dst, int s, bit [45:0] la, bit [31:0] mask, int trk);
  flit_t f = '0;
  f[FWD_OP_LSB+:3] = 3'(op);
  f[FWD_DST_LSB+:5] = 5'(dst);
  f[FWD_SLICE_LSB+:4] = 4'(s);
  f[FWD_LADDR_LSB+:46] = la;
  f[FWD_WMASK_LSB+:32] = mask;
  f[FWD_TRK_LSB+:6] = 6'(trk);
  return f;
endfunction

// answers the network took from client c for injected forwards
function automatic int swallowed_answers(int c, int trk, output int op);
  int n = 0;
  op = -1;
  foreach (u_net.swallowed[c][i]) begin
    flit_t f = u_net.swallowed[c][i];
    if (f[RSP_OP_LSB +: 4] >= RSP_FWDACK && f[RSP_OP_LSB +: 4] <= RSP_NOTOWNER && int'(f[RSP_TRK_LSB +: 6]) == trk) begin
      n++;
      op = int'(f[RSP_OP_LSB+:4]);
    end else if (f[DAT_OP_LSB +: 3] == DAT_FWDDATA && int'(f[DAT_TRK_LSB +: 6]) == trk && f[DAT_LAST_LSB]) begin
      n++;
      op = 16;
    end
  end
  return n;
endfunction

task automatic inject_fwd(int c, int op, int dst, bit [45:0] la, bit [31:0] mask, int trk);
  u_net.inject_client(c, 0, tu_fwd(op, dst, home_of(la), la, mask, trk));
  cycles(60);
endtask

// a client reset alone clears the sticky error
task automatic reset_client(int c);
  reset_alone(c, 20, 0);
  cycles(20);
  checks++;
  if (c_proto_err[c]) fail($sformatf("client %0d protocol error still set after its reset", c));
endtask

task automatic stray_traffic(int m, int gp, int a, int k);
  bit [45:0] la = line_at(k % NS, 45, 1 + k);
  rd(m, la, all_words());
  wr(gp, la, wbit(1));
  rd(gp, la, wbit(1));
  wr(m, line_at(k % NS, 46, 1 + k), all_words());
  rd(a, la, all_words());
endtask

task automatic test_tu_stray_messages();
  int m = mesi_id(0), gp = gpu_id(0), a = acc_id(0);
  bit [45:0] la = line_at(0, 47, 1);
  bit [45:0] lb = line_at(1, 47, 1);
  int n, op;
  string name;
  tu_short_hangs();
  u_net.log_en[m]  = 1;
  u_net.log_en[gp] = 1;

  // MESI unit: well-formed forwards for a line it never requested
  u_net.swallow[m] = 1;
  inject_fwd(m, FWD_REQV, m, la, wbit(3), 11);
  inject_fwd(m, FWD_RVKO, m, la, wbit(3) | wbit(4), 12);
  inject_fwd(m, FWD_REQODATA, m, lb, all_words(), 13);
  inject_fwd(m, FWD_INV, m, lb, all_words(), 14);
  for (int trk = 11; trk <= 13; trk++) begin
    n = swallowed_answers(m, trk, op);
    checks++;
    if (n != 1 || op != RSP_NOTOWNER)
      fail($sformatf(
           "MESI unit answered an unrequested forward %0d times, last op%0d; expected one NotOwner",
           n,
           op
           ));
  end
  n = swallowed_answers(m, 14, op);
  checks++;
  if (n != 1 || op != RSP_INVACK)
    fail($sformatf("MESI unit answered an Inv for an unshared line %0d times", n));
  $display("  MESI unit protocol error after forwards for unrequested lines: %0d", c_proto_err[m]);

  // MESI unit: malformed forwards
  for (int k = 0; k < 4; k++) begin
    checks++;
    case (k)
      0: begin
        name = "opcode 6";
        inject_fwd(m, 6, m, la, wbit(1), 20);
      end
      1: begin
        name = "opcode 7";
        inject_fwd(m, 7, m, la, wbit(1), 21);
      end
      2: begin
        name = "zero mask";
        inject_fwd(m, FWD_REQV, m, la, 0, 22);
      end
      default: begin
        name = "mask past the line";
        inject_fwd(m, FWD_REQV, m, la, WORDS < 32 ? wbit(WORDS) : 0, 23);
      end
    endcase
    if (!c_proto_err[m])
      fail($sformatf("MESI unit did not raise its protocol error on a forward with %s", name));
    cycles(10);
    // traffic still completes
    u_net.swallow[m] = 0;
    stray_traffic(m, gp, a, k);
    wait_idle();
    checks++;
    if (!c_proto_err[m]) fail("MESI unit protocol error is not sticky");
    u_net.swallow[m] = 1;
    cmd_maker::put(m, CMD_FLUSH, 0, 0);
    wait_idle();
    u_net.swallow[m] = 0;
    reset_client(m);
    u_net.swallow[m] = 1;
  end
  u_net.swallow[m] = 0;

  // MESI unit: responses and data with no outstanding request
  u_net.inject_client(m, 1, make_rsp(RSP_RSPO, m, 0, 8'hF0, 3, all_words(), 0));
  u_net.inject_client(m, 1, make_rsp(RSP_RSPWB, m, 0, 8'hF1, 3, all_words(), 0));
  u_net.inject_client(m, 1, make_rsp(RSP_PULL, m, 0, 8'hF2, 3, all_words(), 0));
  u_net.inject_client(m, 1, make_rsp(RSP_ERR, m, 0, 8'hF3, 3, all_words(), ERR_FILL));
  for (int ch = 0; ch < LINE_BYTES / 32; ch++)
    u_net.inject_client(
        m, 2, make_dat(
        DAT_RSPS, m, 0, 8'hF4, 3, ch, 8'hFF, '1, ch == LINE_BYTES / 32 - 1, {8{32'hDEAD_BEEF}}, 0));
  cycles(100);
  $display("  MESI unit protocol error after stray RSP and DAT: %0d", c_proto_err[m]);
  stray_traffic(m, gp, a, 5);
  wait_idle();
  // a stray DAT while a GetS of its own waits
  u_net.hold_c[m][2] = 1;
  rd(m, line_at(0, 45, 9), all_words());
  cycles(100);
  for (int ch = 0; ch < LINE_BYTES / 32; ch++)
    u_net.inject_client(
        m, 2, make_dat(
        DAT_RSPS, m, 0, 8'hF5, 3, ch, 8'hFF, '1, ch == LINE_BYTES / 32 - 1, {8{32'hBAD0_0BAD}}, 0));
  cycles(10);
  u_net.hold_c[m][2] = 0;
  wait_idle();
  cmd_maker::put(m, CMD_FLUSH, 0, 0);
  wait_idle();
  reset_client(m);

  // GPU unit: every forward and Inv is answered and raises the error
  u_net.swallow[gp] = 1;
  for (int k = 0; k < 6; k++) begin
    int fop = (k == 5) ? FWD_INV : k;
    inject_fwd(gp, fop, gp, la, (fop == FWD_INV) ? all_words() : wbit(k), 30 + k);
    n = swallowed_answers(gp, 30 + k, op);
    checks++;
    if (n != 1 || op != ((fop == FWD_INV) ? RSP_INVACK : RSP_NOTOWNER))
      fail($sformatf("GPU unit answered forward op%0d %0d times with op%0d", fop, n, op));
    checks++;
    if (!c_proto_err[gp])
      fail($sformatf("GPU unit did not raise its protocol error on forward op%0d", fop));
    stray_traffic(m, gp, a, 6 + k);
    wait_idle();
    reset_client(gp);
  end
  u_net.swallow[gp] = 0;

  // GPU unit: responses and data with no outstanding access
  u_net.inject_client(gp, 1, make_rsp(RSP_RSPWT, gp, 0, 8'hF0, 3, wbit(0), 0));
  u_net.inject_client(gp, 1, make_rsp(RSP_PULL, gp, 0, 8'hF1, 3, wbit(0), 0));
  u_net.inject_client(gp, 2, make_dat(DAT_RSPV, gp, 0, 8'hF2, 3, 0, 8'h01, 32'h0000_000F, 1, '0, 0
                      ));
  u_net.inject_client(gp, 2, make_dat(
                      DAT_RSPWTDATA, gp, 0, 8'hF3, 3, 0, 8'h01, 32'h0000_000F, 1, '0, 0));
  cycles(100);
  $display("  GPU unit protocol error after stray RSP and DAT: %0d", c_proto_err[gp]);
  for (int k = 0; k < 4; k++) stray_traffic(m, gp, a, 12 + k);
  wait_idle();
  cmd_maker::put(m, CMD_FLUSH, 0, 0);
  wait_idle();
  reset_client(gp);
  reset_client(m);
endtask

`SHN_TB_TEST("test_tu_stray_messages", test_tu_stray_messages)

// ---------------------------------------------------------------------------
// test_tu_wb_after_reset: every writeback buffer usable after reset
// ---------------------------------------------------------------------------
// shn_mesi_tu keeps each of its WB_DEPTH buffers (default 2, as the
// testbench instantiates it) until RspWB. With every RspWB held in the
// network, WB_DEPTH ReqWBs must be on the link at once.
task automatic wb_fill(string when, int round);
  int m = mesi_id(0);
  bit [45:0] ls[$];
  longint t0 = longint'(cycle);
  int n;
  for (int i = 0; i <= TU_WB_DEPTH; i++) ls.push_back(line_at(i % NS, 50 + round, 1 + i));
  foreach (ls[i]) wr(m, ls[i], all_words());
  foreach (ls[i]) cmd_maker::put(m, CMD_EVICT, ls[i], all_words());
  u_net.park_rsp_op[m] = RSP_RSPWB;
  for (int k = 0; k < 3000 && u_net.parked[m].size() < TU_WB_DEPTH; k++) @(posedge clk);
  cycles(200);
  n = log_count(m, 0, 1, REQ_WB, t0, longint'(cycle));
  checks++;
  if (n != TU_WB_DEPTH)
    fail($sformatf(
         "%s: %0d ReqWB on the link with every RspWB held, expected %0d", when, n, TU_WB_DEPTH));
  u_net.release_parked(m);
  wait_idle();
  n = log_count(m, 0, 1, REQ_WB, t0, longint'(cycle));
  checks++;
  if (n != TU_WB_DEPTH + 1)
    fail($sformatf("%s: %0d ReqWB in all, expected %0d", when, n, TU_WB_DEPTH + 1));
endtask

task automatic test_tu_wb_after_reset();
  int m = mesi_id(0);
  tu_short_hangs();
  u_net.log_en[m] = 1;
  // the test starts in the first cycles after the block reset
  wb_fill("after the block reset", 0);
  // the unit reset alone, quiesced, then used at once
  cmd_maker::put(m, CMD_FLUSH, 0, 0);
  wait_idle();
  reset_alone(m, 10, 0);
  wb_fill("after the unit reset", 1);
  // and again after a block reset
  cmd_maker::put(m, CMD_FLUSH, 0, 0);
  wait_idle();
  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  forget_state();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  wait_links();
  wb_fill("after a second block reset", 2);
endtask

`SHN_TB_TEST("test_tu_wb_after_reset", test_tu_wb_after_reset)

// ---------------------------------------------------------------------------
// test_tu_fwd_inv_fairness: forwards and Inv share one FWD path
// ---------------------------------------------------------------------------
// Section 6.6 lets a request wait only for older requests on its words.
// A forward or Inv waiting at a FWD output or in a unit may therefore be
// overtaken by messages of the other kind from younger requests only as
// far as a queue allows: at the home output by at most NUM_TRACKERS (every
// tracker queued once), in shn_mesi_tu by at most its
// FWD_DEPTH of 4 and in shn_gpu_tu by at most its FWD_DEPTH of 2.

typedef struct {
  int     rk;
  int     kind;
  longint tc;
  int     over;
} fair_t;
fair_t fair_q[$];
int fair_max[2];
int fair_sent[2];
bit fair_on = 0;

// home side: slice 0 toward client m
task automatic fair_monitor(int m);
  while (fair_on) begin
    @(posedge clk);
    foreach (fexp[rk]) begin
      foreach (fexp[rk][i]) begin
        if (fexp[rk][i].dst == m && reqs.exists(
                rk
            ) && reqs[rk].committed && reqs[rk].slice == 0) begin
          int kind = (fexp[rk][i].op == FWD_INV) ? 1 : 0;
          bit have = 0;
          foreach (fair_q[j]) if (fair_q[j].rk == rk && fair_q[j].kind == kind) have = 1;
          if (!have) begin
            fair_t e;
            e.rk   = rk;
            e.kind = kind;
            e.tc   = reqs[rk].t_commit;
            e.over = 0;
            fair_q.push_back(e);
          end
        end
      end
    end
    if (s_fwd_valid[0] && int'(s_fwd_flit[FWD_DST_LSB+:5]) == m) begin
      int kind = (s_fwd_flit[FWD_OP_LSB+:3] == FWD_INV) ? 1 : 0;
      int tk = tkey(0, int'(s_fwd_flit[FWD_TRK_LSB+:6]));
      longint tc = -1;
      int rk = trk_req.exists(tk) ? trk_req[tk] : -1;
      if (rk >= 0 && reqs.exists(rk)) tc = reqs[rk].t_commit;
      fair_sent[kind]++;
      for (int j = fair_q.size() - 1; j >= 0; j--) begin
        if (fair_q[j].rk == rk && fair_q[j].kind == kind) fair_q.delete(j);
        else if (fair_q[j].kind != kind && tc > fair_q[j].tc) begin
          fair_q[j].over++;
          if (fair_q[j].over > fair_max[1-kind]) fair_max[1-kind] = fair_q[j].over;
        end
      end
    end
  end
endtask

// unit side: each message delivered to client c and its answer, from the
// link log; returns the largest overtake count of each kind
typedef struct {
  longint td;
  longint ta;
  int     kind;
  int     s;
  int     trk;
} fair_msg_t;

task automatic unit_overtakes(int c, longint t0, output int most[2], output int unanswered);
  fair_msg_t msgs[$];
  most[0] = 0;
  most[1] = 0;
  unanswered = 0;
  foreach (u_net.log_q[c][i]) begin
    if (u_net.log_q[c][i].to_client && u_net.log_q[c][i].cls == 0 && u_net.log_q[c][i].t >= t0) begin
      fair_msg_t x;
      x.td = u_net.log_q[c][i].t;
      x.ta = -1;
      x.kind = (u_net.log_q[c][i].f[FWD_OP_LSB+:3] == FWD_INV) ? 1 : 0;
      x.s = int'(u_net.log_q[c][i].f[FWD_SLICE_LSB+:4]);
      x.trk = int'(u_net.log_q[c][i].f[FWD_TRK_LSB+:6]);
      msgs.push_back(x);
    end
  end
  // answers in order, each to the oldest unanswered message of its key
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    int kind = -1, s = -1, trk = -1;
    if (u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0) continue;
    if (u_net.log_q[c][i].cls == 2 && f[RSP_OP_LSB+:4] >= RSP_FWDACK) begin
      kind = (f[RSP_OP_LSB+:4] == RSP_INVACK) ? 1 : 0;
      s = int'(f[RSP_SLICE_LSB+:4]);
      trk = int'(f[RSP_TRK_LSB+:6]);
    end else if (u_net.log_q[c][i].cls == 3 && f[DAT_OP_LSB +: 3] == DAT_FWDDATA && f[DAT_LAST_LSB]) begin
      kind = 0;
      s = int'(f[DAT_SLICE_LSB+:4]);
      trk = int'(f[DAT_TRK_LSB+:6]);
    end
    if (kind < 0) continue;
    foreach (msgs[j]) begin
      if (msgs[j].ta < 0 && msgs[j].kind == kind && msgs[j].s == s && msgs[j].trk == trk &&
            msgs[j].td <= u_net.log_q[c][i].t) begin
        msgs[j].ta = u_net.log_q[c][i].t;
        break;
      end
    end
  end
  foreach (msgs[j]) begin
    int over = 0;
    if (msgs[j].ta < 0) begin
      unanswered++;
      continue;
    end
    foreach (msgs[i])
    if (msgs[i].kind != msgs[j].kind && msgs[i].td > msgs[j].td && msgs[i].ta >= 0 && msgs[i].ta < msgs[j].ta)
      over++;
    if (over > most[msgs[j].kind]) most[msgs[j].kind] = over;
  end
endtask

task automatic test_tu_fwd_inv_fairness();
  int m = mesi_id(0), gp = gpu_id(0);
  bit [45:0] mls[$], sls[$];
  int lines = 12, rounds = 2, only_period = 0;
  int most[2], unanswered;
  longint t0;
  tu_short_hangs();
  u_net.log_en[m]  = 1;
  u_net.log_en[gp] = 1;
  for (int i = 0; i < lines; i++) begin
    mls.push_back(line_at(0, 52 + i % 4, 1 + i / 4));
    sls.push_back(line_at(0, 56 + i % 4, 1 + i / 4));
  end
  foreach (mls[i]) wr(m, mls[i], all_words());
  wait_idle();

  t0 = longint'(cycle);
  fair_on = 1;
  fork
    fair_monitor(m);
  join_none
  // FWD credits of slice 0 return on a fixed period, so a queue forms there
  void'($value$plusargs("fair_period=%d", only_period));
  for (int period = 1; period <= 4; period++) begin
    if (only_period > 0 && period != only_period) continue;
    $display("  FWD credits of slice 0 every %0d cycles from cycle %0d", period, cycle);
    u_net.fwd_crd_period[0] = period;
    for (int r = 0; r < rounds; r++) begin
      foreach (sls[i]) rd(m, sls[i], all_words());
      wait_idle();
      // forwarded ReqV to the M lines on disjoint words, ReqWT to the S lines
      for (int i = 0; i < lines; i++) begin
        for (int k = 0; k < NUM_ACC; k++) begin
          rd(acc_id(k), mls[(i+k)%lines], wbit((k + r) % WORDS));
          if (k == i % NUM_ACC) wr(acc_id(k), sls[i], wbit(r % WORDS));
        end
      end
      wait_idle();
    end
  end
  u_net.fwd_crd_period[0] = 0;
  fair_on = 0;
  cycles(2);
  figure = $sformatf(
      "home FWD output: %0d forwards, %0d Inv, overtaken at most %0d and %0d times (bound %0d)",
      fair_sent[0],
      fair_sent[1],
      fair_max[0],
      fair_max[1],
      NUM_TRACKERS
  );
  checks++;
  if (fair_sent[0] == 0 || fair_sent[1] == 0)
    fail("the flood sent no forward or no Inv to the MESI unit");
  if (fair_max[0] > NUM_TRACKERS || fair_max[1] > NUM_TRACKERS)
    fail($sformatf("home FWD output starves one kind: %s", figure));
  foreach (fair_q[j])
    fail($sformatf("%s: forward kind %0d never left slice 0", rname(fair_q[j].rk), fair_q[j].kind));

  // the MESI unit
  unit_overtakes(m, t0, most, unanswered);
  $display("  MESI unit: forwards overtaken at most %0d times, Inv at most %0d times (bound %0d)",
           most[0], most[1], FAIR_MESI_DEPTH);
  checks++;
  if (unanswered != 0) fail($sformatf("MESI unit left %0d forwards or Inv unanswered", unanswered));
  if (most[0] > FAIR_MESI_DEPTH || most[1] > FAIR_MESI_DEPTH)
    fail($sformatf("MESI unit overtakes forwards %0d times and Inv %0d times", most[0], most[1]));

  // the GPU unit, with forwards and Inv injected at its link
  t0 = longint'(cycle);
  u_net.swallow[gp] = 1;
  u_net.hold_c[gp][0] = 1;
  for (int i = 0; i < 96; i++) begin
    int fop = (i % 3 == 2) ? FWD_INV : ((i % 2) ? FWD_RVKO : FWD_REQV);
    u_net.inject_client(
        gp, 0, tu_fwd(
        fop, gp, 0, mls[i%lines], (fop == FWD_INV) ? all_words() : wbit(i % WORDS), i % 64));
    if (i % 8 == 7) u_net.hold_c[gp][0] = 0;
    rd(gp, sls[i%lines], wbit(i % WORDS));
    cycles(i % 4);
  end
  u_net.hold_c[gp][0] = 0;
  wait_idle();
  u_net.swallow[gp] = 0;
  unit_overtakes(gp, t0, most, unanswered);
  $display("  GPU unit: forwards overtaken at most %0d times, Inv at most %0d times (bound %0d)",
           most[0], most[1], FAIR_GPU_DEPTH);
  checks++;
  if (unanswered != 0)
    fail($sformatf("GPU unit left %0d injected forwards or Inv unanswered", unanswered));
  if (most[0] > FAIR_GPU_DEPTH || most[1] > FAIR_GPU_DEPTH)
    fail($sformatf("GPU unit overtakes forwards %0d times and Inv %0d times", most[0], most[1]));
  reset_client(gp);
endtask

`SHN_TB_TEST("test_tu_fwd_inv_fairness", test_tu_fwd_inv_fairness)

// ---------------------------------------------------------------------------
// test_reset_alone_fwd: a client reset alone answers every forward it took
// ---------------------------------------------------------------------------
// A MESI L1 takes a line in S and drops it silently, so the home still
// lists it as a sharer, and another client's ReqWT or ReqO sends it an Inv.
// The client is quiesced 0 to 3 cycles after the Inv entered its unit and
// reset alone for 3 to 6 cycles once quiet. The InvAck must leave before
// quiet rises, and the write and the later requests of the line complete
// within the bound. The GPU unit meets an injected Inv or RvkO the same way
// with a load and a store in flight, and an accelerator meets a real Inv.

// returns after the rising edge that transfers a FWD of opcode op for line
// la into client c
task automatic wait_fwd_enter(int c, int op, bit [45:0] la, output bit seen);
  seen = 0;
  for (int n = 0; n < 3000 && !seen; n++) begin
    @(negedge clk);
    seen = c_fwd_valid[c] && int'(c_fwd_flit[c*96+FWD_OP_LSB+:3]) == op &&
        c_fwd_flit[c*96+FWD_LADDR_LSB+:46] == la;
  end
  if (seen) @(posedge clk);
  checks++;
  if (!seen) fail($sformatf("client %0d: no FWD op%0d for line %0h", c, op, la));
endtask

task automatic test_reset_alone_fwd();
  int m = mesi_id(0), gp = gpu_id(0), a = acc_id(0), b = acc_id(1);
  bit seen;
  tu_short_hangs();
  u_net.log_en[m]  = 1;
  u_net.log_en[gp] = 1;
  u_net.log_en[a]  = 1;

  // MESI unit: every offset, ReqWT and ReqO, a GetS in flight in odd cases
  for (int k = 0; k < 8; k++) begin
    int off = k % 4;
    int len = 3 + (k + k / 4) % 4;
    bit [45:0] la = line_at(k % NS, 58, 1 + k);
    bit [45:0] lb = line_at((k + 1) % NS, 59, 1 + k);
    rd(m, la, all_words());
    wait_idle();
    cmd_maker::put(m, CMD_DROP_S, la, all_words());
    wait_idle();
    if (k % 2) rd(m, lb, all_words());
    if (k < 4) wr(b, la, wbit(1));
    else own(b, la, wbit(1));
    wait_fwd_enter(m, FWD_INV, la, seen);
    if (!seen) return;
    repeat (off) @(posedge clk);
    reset_alone(m, len, (k == 7) ? 2 : 0);
    rd(m, lb, all_words());
    wait_idle();
    rd(a, la, all_words());
    rd(m, la, all_words());
    wait_idle();
    // a lost answer holds the line for ever, so the cases after it say nothing
    if (errors > 0) return;
  end

  // GPU unit: an injected Inv or RvkO with a load and a store in flight
  u_net.swallow[gp] = 1;
  for (int k = 0; k < 4; k++) begin
    bit [45:0] lx = line_at(k % NS, 60, 1 + k);
    bit [45:0] ly = line_at((k + 1) % NS, 61, 1 + k);
    int op = (k % 2) ? FWD_RVKO : FWD_INV;
    rd(gp, lx, wbit(k) | wbit(k + 4));
    wr(gp, ly, wbit(2));
    u_net.inject_client(gp, 0, tu_fwd(
                        op, gp, home_of(lx), lx, (k % 2) ? wbit(3) : all_words(), 40 + k));
    wait_fwd_enter(gp, op, lx, seen);
    if (!seen) return;
    repeat (k) @(posedge clk);
    reset_alone(gp, 3 + k, 0);
    rd(gp, lx, wbit(0));
    wait_idle();
    if (errors > 0) return;
  end
  u_net.swallow[gp] = 0;

  // accelerator: a real Inv after a silent drop of S
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(k % NS, 62, 1 + k);
    share(a, la);
    wait_idle();
    cmd_maker::put(a, CMD_DROP_S, la, all_words());
    wait_idle();
    wr(b, la, wbit(0));
    wait_fwd_enter(a, FWD_INV, la, seen);
    if (!seen) return;
    repeat (k) @(posedge clk);
    reset_alone(a, 3 + k, 0);
    rd(a, la, all_words());
    wait_idle();
  end
endtask

`SHN_TB_TEST("test_reset_alone_fwd", test_reset_alone_fwd)

// ---------------------------------------------------------------------------
// test_cas_payload_lanes: CAS payloads enable the compare lanes
// ---------------------------------------------------------------------------
// A GPU client and an accelerator each send CAS of word 5, of words 2 and 3
// and of the last pair, once with a compare value that matches and once
// with one that does not. The reference model checks every byte enable of
// the payload.
task automatic test_cas_payload_lanes();
  int gp = gpu_id(0), a = acc_id(0);
  bit [45:0] la = line_at(0, 63, 1);
  int words[3] = '{5, 2, WORDS - 4};
  for (int r = 0; r < 2; r++) begin
    foreach (words[i]) begin
      for (int hit = 0; hit < 2; hit++) begin
        int w = words[i];
        bit [63:0] cmpv = {sh_get(la, w + 1), sh_get(la, w)};
        if (!hit) cmpv = ~cmpv;
        amo(r ? a : gp, la, w, AMO_CAS, 1'(i != 0), {main_rng().next(), main_rng().next()}, cmpv);
        wait_idle();
      end
    end
  end
  rd(a, la, all_words());
  wait_idle();
endtask

`SHN_TB_TEST("test_cas_payload_lanes", test_cas_payload_lanes)

`endif
