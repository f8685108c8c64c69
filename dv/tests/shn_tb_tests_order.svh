// ============================================================================
// shn_tb_tests_order.svh : same-client order on one word under contention
// ============================================================================

// ---------------------------------------------------------------------------
// Word shares
// ---------------------------------------------------------------------------
// Granule g of every line of the test is written by client g mod NC alone.
// Other clients read it, share its line and take the line whole (MESI), but
// never change it, so each word's value follows from its writer's own link.
function automatic bit [31:0] order_share(int c);
  bit [31:0] m = 0;
  for (int g = 0; g < WORDS / 2; g++) if (g % NC == c) m |= 32'd3 << (2 * g);
  return m;
endfunction

// ---------------------------------------------------------------------------
// One client's link, read back from the network log
// ---------------------------------------------------------------------------
typedef struct {
  int        at;
  bit [2:0]  op;
  bit [45:0] laddr;
  bit [31:0] wmask;
  bit [2:0]  amo_op;
  bit        amo_size;
  int        txn;
  bit [31:0] pay_val[32];
  bit [3:0]  pay_be[32];
  bit [31:0] pay_mask;
  int        done_at;
  int        rsp;
  bit [3:0]  err;
  bit [31:0] got_val[32];
  bit [31:0] got_mask;
} order_req_t;

// an answer to a forward: words given up and words whose value it carries
typedef struct {
  int        at;
  bit [45:0] laddr;
  bit [31:0] gone;
  bit [31:0] carried;
  bit [31:0] val[32];
  bit        applied;
} order_answer_t;

// what the client's own requests and answers leave in one line
typedef struct {
  bit [31:0] val[32];
  bit [3:0]  known[32];
  bit [31:0] owned;
} order_line_t;

localparam int ORDER_DAT = 16;

order_req_t order_reqs[$];
order_answer_t order_answers[$];
bit [31:0] order_val[longint];
bit [3:0] order_known[longint];
bit [31:0] order_owned[longint];

// races seen: requests sent while an older request of their client that
// writes or takes a shared word was still unanswered
int order_raced[3];
int order_raced_op[8];
int order_owned_err = 0;
int order_reread = 0;
int order_windows = 0;
int order_judged = 0;

function automatic string order_op_name(bit [2:0] op);
  case (op)
    REQ_V:      return "ReqV";
    REQ_S:      return "ReqS";
    REQ_WT:     return "ReqWT";
    REQ_O:      return "ReqO";
    REQ_WTDATA: return "ReqWT+data";
    REQ_ODATA:  return "ReqO+data";
    REQ_WB:     return "ReqWB";
    default:    return "reserved";
  endcase
endfunction

function automatic string order_rsp_name(int rsp, bit [3:0] err);
  case (rsp)
    int'(RSP_RSPO):                  return "RspO";
    int'(RSP_RSPWT):                 return "RspWT";
    int'(RSP_RSPWB):                 return "RspWB";
    int'(RSP_ERR):                   return $sformatf("RspErr %0d", err);
    ORDER_DAT + int'(DAT_RSPV):      return "RspV";
    ORDER_DAT + int'(DAT_RSPS):      return "RspS";
    ORDER_DAT + int'(DAT_RSPODATA):  return "RspO+data";
    ORDER_DAT + int'(DAT_RSPWTDATA): return "RspWT+data";
    default:                         return $sformatf("response %0d", rsp);
  endcase
endfunction

function automatic int order_rsp_of(bit [2:0] op);
  case (op)
    REQ_V:      return ORDER_DAT + int'(DAT_RSPV);
    REQ_S:      return ORDER_DAT + int'(DAT_RSPS);
    REQ_WT:     return int'(RSP_RSPWT);
    REQ_O:      return int'(RSP_RSPO);
    REQ_WTDATA: return ORDER_DAT + int'(DAT_RSPWTDATA);
    REQ_ODATA:  return ORDER_DAT + int'(DAT_RSPODATA);
    default:    return int'(RSP_RSPWB);
  endcase
endfunction

function automatic bit order_writes(bit [2:0] op);
  return op == REQ_WT || op == REQ_WTDATA || op == REQ_O || op == REQ_ODATA || op == REQ_WB;
endfunction

// words a request reads or writes
function automatic bit [31:0] order_span(order_req_t r);
  return (r.op == REQ_S) ? line_mask() : r.wmask;
endfunction

// Requests, payloads and final responses are matched by txn, and forward
// answers by the slice and tracker of the forward.
function automatic void order_parse(int c);
  int                   open_txn [int];
  bit            [ 2:0] fwd_op   [int];
  bit            [45:0] fwd_laddr[int];
  bit            [31:0] fwd_mask [int];
  order_answer_t        part     [int];
  order_reqs.delete();
  order_answers.delete();
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    int cls = u_net.log_q[c][i].cls;
    if (!u_net.log_q[c][i].to_client && cls <= 1) begin
      order_req_t r;
      r.at = i;
      r.op = f[REQ_OP_LSB+:3];
      r.laddr = f[REQ_LADDR_LSB+:46];
      r.wmask = f[REQ_WMASK_LSB+:32];
      r.amo_op = f[REQ_AMO_LSB+:3];
      r.amo_size = f[REQ_AMOSZ_LSB];
      r.txn = int'(f[REQ_TXN_LSB+:8]);
      r.pay_mask = 0;
      r.done_at = -1;
      r.rsp = -1;
      r.err = 0;
      r.got_mask = 0;
      for (int w = 0; w < 32; w++) begin
        r.pay_val[w] = 0;
        r.pay_be[w]  = 0;
        r.got_val[w] = 0;
      end
      if (open_txn.exists(r.txn))
        fail($sformatf("client %0d sent txn %0d again while it was open", c, r.txn));
      open_txn[r.txn] = order_reqs.size();
      order_reqs.push_back(r);
    end else if (!u_net.log_q[c][i].to_client && cls == 2) begin
      int key = int'(f[RSP_SLICE_LSB+:4]) * 64 + int'(f[RSP_TRK_LSB+:6]);
      if (f[RSP_OP_LSB+:4] == RSP_FWDACK && fwd_op.exists(key) && fwd_op[key] != FWD_INV) begin
        order_answer_t a;
        a.at = i;
        a.laddr = fwd_laddr[key];
        a.gone = (fwd_op[key] == FWD_REQV) ? 32'd0 : fwd_mask[key];
        a.carried = 0;
        a.applied = 0;
        for (int w = 0; w < 32; w++) a.val[w] = 0;
        order_answers.push_back(a);
      end
    end else if (!u_net.log_q[c][i].to_client && cls == 3) begin
      int chunk = int'(f[DAT_CHUNK_LSB+:2]);
      bit [7:0] wval = f[DAT_WVAL_LSB+:8];
      if (f[DAT_OP_LSB+:3] == DAT_PAYLOAD) begin
        int txn = int'(f[DAT_TXN_LSB+:8]);
        if (!open_txn.exists(txn)) begin
          fail($sformatf("client %0d payload for txn %0d, which is not open", c, txn));
          continue;
        end
        for (int k = 0; k < 8; k++) begin
          int w = chunk * 8 + k;
          order_reqs[open_txn[txn]].pay_val[w] = f[DAT_DATA_LSB+32*k+:32];
          if (wval[k]) begin
            order_reqs[open_txn[txn]].pay_mask[w] = 1'b1;
            order_reqs[open_txn[txn]].pay_be[w]   = f[DAT_BE_LSB+4*k+:4];
          end
        end
      end else if (f[DAT_OP_LSB+:3] == DAT_FWDDATA) begin
        int key = int'(f[DAT_SLICE_LSB+:4]) * 64 + int'(f[DAT_TRK_LSB+:6]);
        if (!part.exists(key)) begin
          part[key].carried = 0;
          part[key].applied = 0;
          for (int w = 0; w < 32; w++) part[key].val[w] = 0;
        end
        for (int k = 0; k < 8; k++) begin
          if (wval[k]) begin
            part[key].carried[chunk*8+k] = 1'b1;
            part[key].val[chunk*8+k] = f[DAT_DATA_LSB+32*k+:32];
          end
        end
        if (f[DAT_LAST_LSB]) begin
          if (fwd_op.exists(key) && fwd_op[key] != FWD_INV) begin
            part[key].at = i;
            part[key].laddr = fwd_laddr[key];
            part[key].gone = (fwd_op[key] == FWD_REQV) ? 32'd0 : fwd_mask[key];
            order_answers.push_back(part[key]);
          end
          part.delete(key);
        end
      end
    end else if (u_net.log_q[c][i].to_client && cls == 0) begin
      int key = int'(f[FWD_SLICE_LSB+:4]) * 64 + int'(f[FWD_TRK_LSB+:6]);
      fwd_op[key] = f[FWD_OP_LSB+:3];
      fwd_laddr[key] = f[FWD_LADDR_LSB+:46];
      fwd_mask[key] = f[FWD_WMASK_LSB+:32];
    end else if (u_net.log_q[c][i].to_client && cls == 1) begin
      int txn = int'(f[RSP_TXN_LSB+:8]);
      int k;
      if (f[RSP_OP_LSB+:4] == RSP_PULL) continue;
      if (!open_txn.exists(txn)) begin
        fail($sformatf("client %0d response for txn %0d, which is not open", c, txn));
        continue;
      end
      k = open_txn[txn];
      order_reqs[k].rsp = int'(f[RSP_OP_LSB+:4]);
      order_reqs[k].err = f[RSP_ERR_LSB+:4];
      order_reqs[k].done_at = i;
      open_txn.delete(txn);
    end else if (u_net.log_q[c][i].to_client && cls == 2) begin
      int txn = int'(f[DAT_TXN_LSB+:8]);
      int chunk = int'(f[DAT_CHUNK_LSB+:2]);
      bit [7:0] wval = f[DAT_WVAL_LSB+:8];
      int k;
      if (!open_txn.exists(txn)) begin
        fail($sformatf("client %0d data response for txn %0d, which is not open", c, txn));
        continue;
      end
      k = open_txn[txn];
      // the old value of an atomic sits in the lanes of its named words
      for (int j = 0; j < 8; j++) begin
        int w = chunk * 8 + j;
        bit take = wval[j];
        if (f[DAT_OP_LSB+:3] == DAT_RSPWTDATA) take = order_reqs[k].wmask[w];
        if (take) begin
          order_reqs[k].got_mask[w] = 1'b1;
          order_reqs[k].got_val[w]  = f[DAT_DATA_LSB+32*j+:32];
        end
      end
      if (f[DAT_LAST_LSB]) begin
        order_reqs[k].rsp = ORDER_DAT + int'(f[DAT_OP_LSB+:3]);
        order_reqs[k].done_at = i;
        open_txn.delete(txn);
      end
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Program order
// ---------------------------------------------------------------------------
function automatic order_line_t order_load(bit [45:0] la);
  order_line_t st;
  for (int w = 0; w < 32; w++) begin
    st.val[w]   = order_val.exists(wkey(la, w)) ? order_val[wkey(la, w)] : 32'd0;
    st.known[w] = order_known.exists(wkey(la, w)) ? order_known[wkey(la, w)] : 4'h0;
  end
  st.owned = order_owned.exists(longint'(la)) ? order_owned[longint'(la)] : 32'd0;
  return st;
endfunction

function automatic void order_store(bit [45:0] la, order_line_t st);
  for (int w = 0; w < 32; w++) begin
    order_val[wkey(la, w)]   = st.val[w];
    order_known[wkey(la, w)] = st.known[w];
  end
  order_owned[longint'(la)] = st.owned;
endfunction

function automatic bit [31:0] order_bytes(bit [3:0] be);
  bit [31:0] m = 0;
  for (int b = 0; b < 4; b++) if (be[b]) m[8*b+:8] = 8'hFF;
  return m;
endfunction

// The response a request must get after every earlier request of its client
// and before every later one. An empty string means it did.
function automatic string order_judge(int c, order_req_t r, order_line_t st);
  bit [31:0] mine = order_share(c);
  bit [31:0] check = order_span(r) & mine;
  string who = $sformatf(
      "client %0d %s txn %0d line %0h words %0h", c, order_op_name(r.op), r.txn, r.laddr, r.wmask
  );
  if (r.done_at < 0) return {who, " got no final response"};
  if (r.op != REQ_WB && (order_span(r) & st.owned) != 0) begin
    if (r.rsp == int'(RSP_ERR) && r.err == ERR_OWNED) return "";
    return {
      who,
      $sformatf(
          " got %s, ERR_OWNED expected because an earlier request of its client took words %0h",
          order_rsp_name(
              r.rsp, r.err
          ),
          order_span(
              r
          ) & st.owned
      )
    };
  end
  if (r.rsp != order_rsp_of(r.op))
    return {
      who,
      $sformatf(
          " got %s, %s expected",
          order_rsp_name(
              r.rsp, r.err
          ),
          order_rsp_name(
              order_rsp_of(r.op), 0
          )
      )
    };
  if (r.op == REQ_WT || r.op == REQ_O || r.op == REQ_WB) return "";
  for (int w = 0; w < int'(WORDS); w++) begin
    if (!check[w] || st.known[w] == 0) continue;
    if (!r.got_mask[w]) return {who, $sformatf(" response lacks word %0d", w)};
    if (((r.got_val[w] ^ st.val[w]) & order_bytes(st.known[w])) != 0)
      return {
        who,
        $sformatf(
            " word %0d = %08h, the earlier requests of its client leave %08h (byte enables %b)",
            w,
            r.got_val[w],
            st.val[w],
            st.known[w]
        )
      };
  end
  return "";
endfunction

// a request's own effect, taken from its payload and response
function automatic order_line_t order_effect(order_req_t r, order_line_t st);
  if (r.rsp == int'(RSP_ERR) || r.done_at < 0) return st;
  case (r.op)
    REQ_WT: begin
      for (int w = 0; w < int'(WORDS); w++) begin
        if (r.wmask[w] && r.pay_mask[w]) begin
          st.val[w]   = be_merge(st.val[w], r.pay_val[w], r.pay_be[w]);
          st.known[w] = st.known[w] | r.pay_be[w];
        end
      end
    end
    REQ_WTDATA: begin
      bit [63:0] old = 0, opd = 0, cmp = 0, nv;
      int w0 = -1;
      for (int w = 0; w < int'(WORDS); w++) if (r.wmask[w] && w0 < 0) w0 = w;
      old[31:0] = (st.known[w0] == 4'hF) ? st.val[w0] : r.got_val[w0];
      opd[31:0] = r.pay_val[w0];
      cmp[31:0] = r.pay_val[w0^4];
      if (r.amo_size == AMO_SIZE_64) begin
        old[63:32] = (st.known[w0+1] == 4'hF) ? st.val[w0+1] : r.got_val[w0+1];
        opd[63:32] = r.pay_val[w0+1];
        cmp[63:32] = r.pay_val[(w0+1)^4];
      end
      nv = amo_apply(r.amo_op, r.amo_size, old, opd, cmp);
      st.val[w0] = nv[31:0];
      st.known[w0] = 4'hF;
      if (r.amo_size == AMO_SIZE_64) begin
        st.val[w0+1]   = nv[63:32];
        st.known[w0+1] = 4'hF;
      end
    end
    // the new owner writes the words locally, out of sight of the link
    REQ_O, REQ_ODATA: begin
      st.owned |= r.wmask;
      for (int w = 0; w < int'(WORDS); w++) if (r.wmask[w]) st.known[w] = 0;
    end
    REQ_WB: begin
      for (int w = 0; w < int'(WORDS); w++) begin
        if (r.wmask[w] && st.owned[w] && r.pay_mask[w]) begin
          st.val[w]   = r.pay_val[w];
          st.known[w] = r.pay_be[w];
        end
      end
      st.owned &= ~r.wmask;
    end
    default: ;
  endcase
  return st;
endfunction

function automatic order_line_t order_answer_effect(order_answer_t a, order_line_t st);
  for (int w = 0; w < int'(WORDS); w++) begin
    if (a.carried[w]) begin
      st.val[w]   = a.val[w];
      st.known[w] = 4'hF;
    end else if (a.gone[w]) begin
      st.known[w] = 0;
    end
  end
  st.owned &= ~a.gone;
  return st;
endfunction

// an answer not yet applied that names words the request touches
function automatic bit order_meets(order_answer_t a, order_req_t r);
  return a.laddr == r.laddr && !a.applied && ((a.gone | a.carried) & order_span(r)) != 0;
endfunction

// Every request of client c is judged against the requests the client sent
// before it, in the order they left the client. An answer that gave words up
// between a request's sending and its response may fall on either side of
// that request at the home, so either outcome is taken.
function automatic void order_check(int c);
  int ai = 0;
  int kind = client_kind[c];
  order_val.delete();
  order_known.delete();
  order_owned.delete();
  order_parse(c);
  foreach (order_reqs[k]) begin
    order_req_t r = order_reqs[k];
    order_line_t st, alt;
    string msg;
    bit raced = 0;
    while (ai < order_answers.size() && order_answers[ai].at < r.at) begin
      if (!order_answers[ai].applied)
        order_store(order_answers[ai].laddr, order_answer_effect(
                    order_answers[ai], order_load(order_answers[ai].laddr)));
      ai++;
    end
    st  = order_load(r.laddr);
    msg = order_judge(c, r, st);
    if (msg != "") begin
      bit any = 0;
      alt = st;
      for (int j = ai; j < order_answers.size() && order_answers[j].at < r.done_at; j++) begin
        if (order_meets(order_answers[j], r)) begin
          alt = order_answer_effect(order_answers[j], alt);
          any = 1;
        end
      end
      if (any && order_judge(c, r, alt) == "") begin
        for (int j = ai; j < order_answers.size() && order_answers[j].at < r.done_at; j++)
        if (order_meets(order_answers[j], r)) order_answers[j].applied = 1;
        st  = alt;
        msg = "";
        order_windows++;
      end
    end
    checks++;
    order_judged++;
    if (msg != "") fail(msg);

    for (int j = k - 1; j >= 0 && j >= k - 64; j--) begin
      bit pending = order_reqs[j].done_at < 0 || order_reqs[j].done_at > r.at;
      bit [31:0] shared = order_span(order_reqs[j]) & order_span(r);
      if (order_reqs[j].laddr != r.laddr || shared == 0) continue;
      if (pending && order_reqs[j].op == REQ_WB && r.op != REQ_WB)
        fail($sformatf(
             "client %0d sent %s txn %0d on line %0h while its ReqWB txn %0d of words %0h was open",
             c,
             order_op_name(
                 r.op
             ),
             r.txn,
             r.laddr,
             order_reqs[j].txn,
             order_reqs[j].wmask
             ));
      if (pending && order_writes(order_reqs[j].op) && (shared & order_share(c)) != 0) raced = 1;
    end
    for (int j = k - 1; j >= 0 && kind == KIND_MESI && r.op == REQ_S; j--) begin
      if (order_reqs[j].laddr != r.laddr) continue;
      if (order_reqs[j].op == REQ_WB) order_reread++;
      break;
    end
    if (raced) begin
      order_raced[kind]++;
      order_raced_op[r.op]++;
      if (r.rsp == int'(RSP_ERR) && r.err == ERR_OWNED) order_owned_err++;
    end
    order_store(r.laddr, order_effect(r, st));
  end
endfunction

// ---------------------------------------------------------------------------
// Programs
// ---------------------------------------------------------------------------
// a non-empty part of the client's share, a word, a pair or more
function automatic bit [31:0] order_pick(int c);
  bit [31:0] mine = order_share(c);
  bit [31:0] m = 0;
  int n = $countones(mine);
  int k = int'(main_rng().range(n - 1));
  int roll = int'(main_rng().range(99));
  for (int w = 0; w < int'(WORDS); w++) begin
    if (mine[w]) begin
      if (k == 0) m[w] = 1'b1;
      k--;
    end
  end
  if (roll < 25) begin
    for (int w = 0; w < int'(WORDS); w++) if (m[w]) m[w^1] = 1'b1;
  end else if (roll < 35) begin
    m = mine;
  end
  return m;
endfunction

// a read that covers some of the words m and maybe words of other clients
function automatic bit [31:0] order_cover(bit [31:0] m);
  bit [31:0] r = 0;
  for (int w = 0; w < int'(WORDS); w++) if (m[w] && (r == 0 || main_rng().chance(50))) r[w] = 1'b1;
  if (main_rng().chance(50)) r |= main_rng().next() & line_mask();
  return r;
endfunction

function automatic void order_write(int c, bit [45:0] la, bit [31:0] m);
  int roll = int'(main_rng().range(99));
  bit [2:0] op = 3'(main_rng().range(6));
  bit [63:0] operand = {main_rng().next(), main_rng().next()};
  bit [63:0] compare = {main_rng().next(), main_rng().next()};
  int w0 = -1;
  for (int w = 0; w < int'(WORDS); w++) if (m[w] && w0 < 0) w0 = w;
  if (roll < 35) wr(c, la, m);
  else if (roll < 55) wr_be(c, la, m, 4'(main_rng().range(1, 15)));
  else if (roll < 80) amo(c, la, w0, op, 0, operand, compare);
  else amo(c, la, w0 & ~1, op, 1, operand, compare);
endfunction

// the round's first line most of the time
function automatic bit [45:0] order_line(bit [45:0] lines[$]);
  int k = 0;
  if (!main_rng().chance(60)) k = int'(main_rng().range(lines.size() - 1));
  return lines[k];
endfunction

function automatic void order_read(int c, bit [45:0] la, bit [31:0] m);
  if (SHARERS_EN && client_kind[c] == KIND_ACC && main_rng().chance(25))
    raw(c, REQ_S, GRAN_LINE, la, all_words(), -1, 0, 0);
  else rd(c, la, order_cover(m));
endfunction

// An accelerator or GPU sends writes and reads of its own words back to
// back. An accelerator also takes words with ReqO or ReqO+data and names them
// again at once, which must be refused, and then writes them back.
function automatic void order_program(int c, bit [45:0] lines[$], int steps);
  for (int i = 0; i < steps; i++) begin
    bit [45:0] la = order_line(lines);
    bit [31:0] m = order_pick(c);
    int roll = int'(main_rng().range(99));
    if (client_kind[c] == KIND_ACC && roll >= 75) begin
      if (main_rng().chance(50)) own(c, la, m);
      else ownd(c, la, m);
      raw(c, REQ_V, GRAN_WORD, la, order_cover(m), -1, 0, 0);
      if (SHARERS_EN && main_rng().chance(40)) raw(c, REQ_S, GRAN_LINE, la, all_words(), -1, 0, 0);
      fence(c);
      // some takes keep their words, so that forwards and evictions meet them
      if (main_rng().chance(60)) begin
        if (main_rng().chance(50)) lwr(c, la, m);
        wb(c, la, m);
        // raw requests do not wait for the ReqWB on their own
        fence(c);
      end
    end else if (roll < 40) begin
      order_write(c, la, m);
      order_read(c, la, m);
    end else if (roll < 60) begin
      order_write(c, la, m);
      order_write(c, la, m);
      order_read(c, la, m);
    end else if (roll < 75) begin
      order_read(c, la, m);
      order_write(c, la, m);
      order_read(c, la, m);
    end else begin
      order_write(c, la, m);
      order_read(c, la, m);
      order_write(c, la, m);
      order_read(c, la, m);
    end
  end
endfunction

// reads of every line of the round, so that a crowded set evicts
function automatic void order_sweep(int c, bit [45:0] lines[$]);
  bit [45:0] visit[$] = lines;
  for (int i = visit.size() - 1; i > 0; i--) begin
    int j = int'(main_rng().range(i));
    bit [45:0] t = visit[i];
    visit[i] = visit[j];
    visit[j] = t;
  end
  foreach (visit[i]) rd(c, visit[i], order_cover(order_share(c) != 0 ? order_share(c) : 32'd1));
endfunction

// A MESI L1 writes its own words in M, evicts the line and reads it again at
// once, so the ReqS follows its own ReqWB. It also takes lines whole without
// writing, which moves every other client's words through it.
function automatic void order_mesi_program(int c, bit [45:0] lines[$], int steps);
  for (int i = 0; i < steps; i++) begin
    bit [45:0] la = order_line(lines);
    int roll = int'(main_rng().range(99));
    if (roll < 50) begin
      wr(c, la, order_pick(c));
      cmd_maker::put(c, CMD_EVICT, la, all_words());
      rd(c, la, order_share(c));
    end else if (roll < 70) begin
      ownd(c, la, all_words());
      cmd_maker::put(c, CMD_EVICT, la, all_words());
    end else if (roll < 85) begin
      rd(c, la, all_words());
    end else begin
      cmd_maker::put(c, CMD_EVICT, la, all_words());
      rd(c, la, order_share(c));
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Network holds
// ---------------------------------------------------------------------------
// Payloads and forward answers toward a slice, and DataPulls, responses and
// forwards toward a client, are held for a few dozen cycles at random, so a
// ReqWT waits for its payload while the reads behind it are already taken.
task automatic order_holds(int span);
  int left_s[NS][4];
  int left_c[NC][3];
  for (int s = 0; s < NS; s++) for (int k = 0; k < 4; k++) left_s[s][k] = 0;
  for (int c = 0; c < NC; c++) for (int k = 0; k < 3; k++) left_c[c][k] = 0;
  for (int t = 0; t < span; t++) begin
    @(posedge clk);
    for (int s = 0; s < NS; s++) begin
      for (int k = 2; k < 4; k++) begin
        if (left_s[s][k] > 0) left_s[s][k]--;
        else if (main_rng().chance(2)) left_s[s][k] = int'(main_rng().range(8, 48));
        u_net.hold_s[s][k] = left_s[s][k] > 0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      for (int k = 0; k < 3; k++) begin
        if (left_c[c][k] > 0) left_c[c][k]--;
        else if (main_rng().chance(1)) left_c[c][k] = int'(main_rng().range(8, 48));
        u_net.hold_c[c][k] = left_c[c][k] > 0;
      end
    end
  end
  for (int s = 0; s < NS; s++) for (int k = 0; k < 4; k++) u_net.hold_s[s][k] = 0;
  for (int c = 0; c < NC; c++) for (int k = 0; k < 3; k++) u_net.hold_c[c][k] = 0;
endtask

// ---------------------------------------------------------------------------
// test_client_order
// ---------------------------------------------------------------------------
// Each round names one line in one of four sets of a slice, and in a third
// of the rounds NUM_WAYS + 2 further lines of that set, which one client
// reads through, so that lines are evicted with owned words and sharers
// while the round runs. Every client runs a short program on its own words
// of those lines at once, under random network holds. Afterwards each
// client's link is replayed in the order it sent its requests, and every
// response must show the client's own latest write.
task automatic test_client_order();
  int rounds = 40;
  int sweeper;
  int next_line[int];
  string per_op = "";
  string kinds;
  void'($value$plusargs("rounds=%d", rounds));
  for (int c = 0; c < NC; c++) u_net.log_en[c] = 1;
  for (int k = 0; k < 3; k++) order_raced[k] = 0;
  for (int k = 0; k < 8; k++) order_raced_op[k] = 0;
`ifndef SHN_TB_NO_MESI
  if (NUM_MESI > 0) g_cli[0].g_mesi.u_l1.reissue_early = 1;
`endif

  for (int r = 0; r < rounds; r++) begin
    int s = int'(main_rng().range(NS - 1));
    int set = int'(main_rng().range(3)) * (NUM_SETS / 4);
    int key = s * NUM_SETS + set;
    bit [45:0] lines[$];
    if (!next_line.exists(key)) next_line[key] = 0;
    // a fresh line misses, an old one may still be resident
    if (main_rng().chance(50)) next_line[key]++;
    lines.push_back(line_at(s, set, next_line[key]));
    if (main_rng().chance(33))
      for (int n = 1; n <= NUM_WAYS + 2; n++) lines.push_back(line_at(s, set, next_line[key] + n));

    sweeper = (lines.size() > 1) ? int'(main_rng().range(NC - 1)) : -1;
    for (int c = 0; c < NC; c++) begin
      bit late = main_rng().chance(50);
      knob_stall[c] = main_rng().chance(70) ? 0 : int'(main_rng().range(5, 30));
      knob_fwd_delay[c] = main_rng().chance(60) ? 0 : int'(main_rng().range(1, 40));
      if (c == sweeper && !late) order_sweep(c, lines);
      if (order_share(c) != 0 && !main_rng().chance(15)) begin
        if (client_kind[c] == KIND_MESI) order_mesi_program(c, lines, int'(main_rng().range(1, 3)));
        else order_program(c, lines, int'(main_rng().range(2, 6)));
      end
      if (c == sweeper && late) order_sweep(c, lines);
    end
    if (main_rng().chance(50)) for (int c = 0; c < NC; c++) cmd_maker::put(c, CMD_FLUSH, 0, 0);
    order_holds(int'(main_rng().range(100, 400)));
    wait_idle();
  end
  for (int c = 0; c < NC; c++) begin
    knob_stall[c] = 10;
    knob_fwd_delay[c] = 0;
  end

  for (int c = 0; c < NC; c++) order_check(c);
  for (int op = 0; op < 7; op++) begin
    if (order_raced_op[op] != 0)
      per_op = {per_op, $sformatf(" %s %0d", order_op_name(3'(op)), order_raced_op[op])};
  end
  kinds = $sformatf("accelerator %0d", order_raced[KIND_ACC]);
  if (NUM_GPU > 0) kinds = {kinds, $sformatf(", GPU %0d", order_raced[KIND_GPU])};
  figure = $sformatf(
      "%0d requests judged in program order, %0d sent behind an unanswered write of their client to a shared word (%s;%s), %0d of them refused ERR_OWNED, %0d judged across a forward answer; %0d commits met an older request of their client",
      order_judged,
      order_raced[KIND_ACC] + order_raced[KIND_GPU] + order_raced[KIND_MESI],
      kinds,
      per_op,
      order_owned_err,
      order_windows,
      n_order_meet
  );
  if (NUM_MESI > 0)
    figure = {figure, $sformatf("; %0d MESI ReqS right after their own ReqWB", order_reread)};
  checks++;
  if (order_raced[KIND_ACC] == 0) fail("no accelerator request raced an older one of its client");
  if (NUM_GPU > 0 && order_raced[KIND_GPU] == 0)
    fail("no GPU request raced an older one of its client");
  if (order_owned_err == 0) fail("no request raced its client's own ReqO into ERR_OWNED");
  if (order_raced_op[REQ_V] == 0 || order_raced_op[REQ_WTDATA] == 0)
    fail("no ReqV or no atomic raced an older write of its client");
  if (SHARERS_EN && order_raced_op[REQ_S] == 0) fail("no ReqS raced an older write of its client");
  if (NUM_MESI > 0 && order_reread == 0) fail("no MESI ReqS followed its own ReqWB");
  for (int c = 0; c < NC; c++) u_net.log_en[c] = 0;
endtask

`SHN_TB_TEST("test_client_order", test_client_order)
