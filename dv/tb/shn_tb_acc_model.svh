// ============================================================================
// shn_tb_acc_model.svh : word-owning accelerator L1 state and protocol
// ============================================================================
// Included in shn_tb_pkg. One class serves every accelerator instance, so the
// model is compiled once however many clients a build has.

class acc_model;
  int          CLIENT;
  int          WORDS;
  int          CHUNKS;
  int unsigned keep_s_pct = 50;
  int unsigned fwd_delay  = 0;
  rand_stream  rng;

  function new(int client, int line_bytes);
    CLIENT = client;
    rng = new($sformatf("acc%0d", client));
    WORDS = line_bytes / 4;
    CHUNKS = line_bytes / 32;
    for (int t = 0; t < 256; t++) out[t].valid = 0;
  endfunction

  function automatic bit stall();
    return rng.chance(knob_stall[CLIENT]);
  endfunction

  function automatic void reset();
    own_val.delete();
    wb_val.delete();
    wb_txn.delete();
    wb_gone.delete();
    pend_own.delete();
    s_val.delete();
    pois_mark.delete();
    mark_be.delete();
    for (int t = 0; t < 256; t++) out[t].valid = 0;
    n_out = 0;
    busy[CLIENT] = 0;
    held.delete();
    req_q.delete();
    wbq_q.delete();
    rsp_q.delete();
    dat_q.delete();
  endfunction

  function automatic void step_cmd();
    if (cmd_ready(CLIENT)) begin
      if (cmd_q[CLIENT][0].kind == CMD_FLUSH) begin
        void'(cmd_q[CLIENT].pop_front());
        flush_all();
      end else if (run_cmd(cmd_q[CLIENT][0])) begin
        void'(cmd_q[CLIENT].pop_front());
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Local state
  // ---------------------------------------------------------------------------
  bit [31:0] own_val[longint];
  bit [31:0] wb_val[longint];
  int        wb_txn[longint];
  bit        wb_gone[longint];
  int        pend_own[longint];
  bit [31:0] s_val[longint]     [32];

  // Granules received poisoned, keyed by their first word, with the bytes
  // written locally since. A mark lives as long as the model holds a word of
  // the granule, owned or in a writeback copy.
  bit        pois_mark[longint];
  bit [ 7:0] mark_be[longint];

  typedef struct {
    bit        valid;
    bit [2:0]  op;
    bit [45:0] laddr;
    bit [31:0] wmask;
    bit [31:0] data[32];
    bit [3:0]  be[32];
    bit [2:0]  amo_op;
    bit        amo_size;
    bit        noinstall;
    bit        raw;
    bit [31:0] rx_val[32];
    bit [31:0] rx_mask;
    bit [15:0] rx_pois;
  } out_t;
  out_t out[256];
  int n_out = 0;
  int next_txn = 0;

  typedef struct {
    flit_t  f;
    longint t;
  } fwd_t;
  fwd_t  held [$];

  flit_t req_q[$];
  flit_t wbq_q[$];
  flit_t rsp_q[$];
  flit_t dat_q[$];


  function automatic longint k(bit [45:0] la, int w);
    return wkey(la, w);
  endfunction

  // ---------------------------------------------------------------------------
  // Poison marks
  // ---------------------------------------------------------------------------
  function automatic bit marked(bit [45:0] la, int w);
    return pois_mark.exists(k(la, w & ~1));
  endfunction

  function automatic void mark_set(bit [45:0] la, int w);
    pois_mark[k(la, w&~1)] = 1;
    mark_be[k(la, w&~1)]   = 8'h00;
  endfunction

  // poison bits of the granules that carry a word of m
  function automatic bit [15:0] marks_of(bit [45:0] la, bit [31:0] m);
    bit [15:0] g = 0;
    for (int w = 0; w < WORDS; w++) if (m[w] && marked(la, w)) g[w/2] = 1'b1;
    return g;
  endfunction

  // A local write of every byte of the granule clears its mark.
  function automatic void mark_write(bit [45:0] la, int w, bit [3:0] be);
    longint key = k(la, w & ~1);
    if (!pois_mark.exists(key)) return;
    mark_be[key][4*(w%2)+:4] |= be;
    if (mark_be[key] == 8'hFF) begin
      pois_mark.delete(key);
      mark_be.delete(key);
    end
  endfunction

  // marks of granules the model no longer holds a word of are dropped
  function automatic void mark_tidy(bit [45:0] la);
    for (int w = 0; w < WORDS; w += 2) begin
      if (!pois_mark.exists(k(la, w))) continue;
      if (own_val.exists(k(la, w)) || own_val.exists(k(la, w + 1))) continue;
      if (wb_val.exists(k(la, w)) || wb_val.exists(k(la, w + 1))) continue;
      pois_mark.delete(k(la, w));
      mark_be.delete(k(la, w));
    end
  endfunction


  // ---------------------------------------------------------------------------
  // Outgoing messages
  // ---------------------------------------------------------------------------
  function automatic void send_req(int txn);
    flit_t f = make_req(
        out[txn].op,
        (out[txn].op == REQ_S) ? GRAN_LINE : GRAN_WORD,
        out[txn].wmask,
        out[txn].laddr,
        CLIENT,
        txn,
        out[txn].amo_op,
        out[txn].amo_size
    );
    if (out[txn].op == REQ_WB) wbq_q.push_back(f);
    else req_q.push_back(f);
  endfunction

  // one DAT message, a flit for each chunk holding a carried word
  function automatic void send_dat(bit [2:0] op, int slice, int txn, int trk, bit [31:0] mask,
                                   bit [31:0] val[32], bit [3:0] be[32], bit keeps,
                                   bit [15:0] marks, bit [31:0] lanes = 0);
    int last_c = -1;
    for (int c = 0; c < CHUNKS; c++) if (mask[c*8+:8] != 0) last_c = c;
    for (int c = 0; c < CHUNKS; c++) begin
      if (mask[c*8+:8] != 0) begin
        bit [255:0] d = '0;
        bit [31:0] bev = '0;
        flit_t f;
        for (int i = 0; i < 8; i++) begin
          d[32*i+:32] = val[c*8+i];
          if (mask[c*8+i] || lanes[c*8+i]) bev[4*i+:4] = be[c*8+i];
        end
        f = make_dat(op, CLIENT, slice, txn, trk, c, mask[c*8+:8], bev, c == last_c, d, keeps);
        f[DAT_POISON_LSB+:4] = marks[c*4+:4];
        dat_q.push_back(f);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Forwards
  // ---------------------------------------------------------------------------
  function automatic bit fwd_blocked(flit_t f);
    bit [45:0] la = f[FWD_LADDR_LSB+:46];
    bit [31:0] m = f[FWD_WMASK_LSB+:32];
    for (int w = 0; w < WORDS; w++) if (m[w] && pend_own.exists(k(la, w))) return 1;
    return 0;
  endfunction

  function automatic void answer_fwd(flit_t f);
    bit [ 2:0] op = f[FWD_OP_LSB+:3];
    int        slice = int'(f[FWD_SLICE_LSB+:4]);
    bit [45:0] la = f[FWD_LADDR_LSB+:46];
    bit [31:0] m = f[FWD_WMASK_LSB+:32];
    int        trk = int'(f[FWD_TRK_LSB+:6]);
    bit [31:0] have = 0;
    bit [31:0] sent;
    bit [15:0] marks;
    bit        wrong = 0;
    bit        as_inv = 0;
    bit        as_data = 0;
    bit        data_out;
    bit [31:0] val                               [32];
    bit [ 3:0] be                                [32];
    bit        keeps;
    for (int w = 0; w < 32; w++) begin
      val[w] = 0;
      be[w]  = 4'hF;
    end
    for (int w = 0; w < WORDS; w++) begin
      if (m[w] && own_val.exists(k(la, w)) && own_dropped.exists(wkey(la, w))) begin
        own_val.delete(k(la, w));
        bel_clr_own(CLIENT, la, 32'd1 << w);
      end
    end
    for (int w = 0; w < WORDS; w++) begin
      if (m[w] && own_val.exists(k(la, w))) begin
        have[w] = 1;
        val[w]  = own_val[k(la, w)];
      end else if (m[w] && wb_val.exists(k(la, w))) begin
        have[w] = 1;
        val[w]  = wb_val[k(la, w)];
      end
    end
    if (have == 0) begin
      rsp_q.push_back(make_rsp(RSP_NOTOWNER, CLIENT, slice, 0, trk, m, 0));
      mark_tidy(la);
      return;
    end

    // answers of the wrong kind a test asks for
    for (int w = 0; w < WORDS; w++) begin
      if (have[w] && fwd_short.exists(k(la, w))) begin
        if (fwd_short[k(la, w)] == 5) as_inv = 1;
        if (fwd_short[k(la, w)] == 4 && op == FWD_REQO) as_data = 1;
      end
    end

    // armed words are left out of a FwdData, as long as one word is still sent
    sent = have;
    if (op != FWD_REQO) begin
      for (int w = 0; w < WORDS; w++)
      if (have[w] && fwd_short.exists(k(la, w)) && fwd_short[k(la, w)] == 1) sent[w] = 0;
      if (sent == 0) sent = have;

      // a word armed with 3 turns the answer into FwdAck, and one armed with
      // 5 into InvAck, neither of which carries a word
      for (int w = 0; w < WORDS; w++)
      if (have[w] && fwd_short.exists(k(la, w)) && fwd_short[k(la, w)] == 3) wrong = 1;
      if (wrong || as_inv) sent = 0;
      for (int w = 0; w < WORDS; w++) if (have[w] && !sent[w]) fwd_short[k(la, w)] = 2;
    end else begin
      for (int w = 0; w < WORDS; w++)
      if (have[w] && fwd_short.exists(k(la, w)) && fwd_short[k(la, w)] inside {4, 5})
        fwd_short.delete(k(la, w));
    end

    // poison marks go with every word sent, and a test can add its own
    data_out = !as_inv && !wrong && (op != FWD_REQO || as_data);
    marks = marks_of(la, sent);
    for (int w = 0; w < WORDS; w++) begin
      if (data_out && sent[w] && fwd_mark.exists(k(la, w))) begin
        marks[w/2] = 1'b1;
        fwd_mark.delete(k(la, w));
      end
    end
    keeps = (op == FWD_REQS) && rng.chance(keep_s_pct) && (sent == m);
    if (op != FWD_REQV) begin
      for (int w = 0; w < WORDS; w++)
      if (have[w] && own_val.exists(k(la, w))) own_val.delete(k(la, w));
      for (int w = 0; w < WORDS; w++) if (have[w] && wb_txn.exists(k(la, w))) wb_gone[k(la, w)] = 1;
      bel_clr_own(CLIENT, la, have);
    end
    if (as_inv) rsp_q.push_back(make_rsp(RSP_INVACK, CLIENT, slice, 0, trk, 0, 0));
    else if (!data_out) rsp_q.push_back(make_rsp(RSP_FWDACK, CLIENT, slice, 0, trk, m, 0));
    else send_dat(DAT_FWDDATA, slice, 0, trk, sent, val, be, keeps, marks);
    if (keeps) begin
      for (int w = 0; w < WORDS; w++) s_val[longint'(la)][w] = val[w];
      bel_set_s(CLIENT, la);
    end
    mark_tidy(la);
  endfunction

  function automatic void drop_s(bit [45:0] la);
    if (s_val.exists(longint'(la))) begin
      s_val.delete(longint'(la));
      bel_clr_s(CLIENT, la);
    end
    for (int t = 0; t < 256; t++)
    if (out[t].valid && out[t].op == REQ_S && out[t].laddr == la) out[t].noinstall = 1;
  endfunction

  function automatic void take_fwd(flit_t f);
    bit   [ 2:0] op = f[FWD_OP_LSB+:3];
    int          slice = int'(f[FWD_SLICE_LSB+:4]);
    bit   [45:0] la = f[FWD_LADDR_LSB+:46];
    int          trk = int'(f[FWD_TRK_LSB+:6]);
    fwd_t        h;
    if (op == FWD_INV) begin
      if (inv_data.exists(longint'(la))) begin
        bit [31:0] val[32];
        bit [ 3:0] be [32];
        for (int w = 0; w < 32; w++) begin
          val[w] = s_val.exists(longint'(la)) ? s_val[longint'(la)][w] : 32'd0;
          be[w]  = 4'hF;
        end
        inv_data.delete(longint'(la));
        send_dat(DAT_FWDDATA, slice, 0, trk, f[FWD_WMASK_LSB+:32], val, be, 0, 16'd0);
      end else begin
        rsp_q.push_back(make_rsp(RSP_INVACK, CLIENT, slice, 0, trk, 0, 0));
      end
      drop_s(la);
      return;
    end
    h.f = f;
    h.t = longint'(cycle) + longint'(fwd_delay) + longint'(knob_fwd_delay[CLIENT]);
    held.push_back(h);
  endfunction

  function automatic void service_held();
    for (int i = 0; i < held.size(); i++) begin
      if (held[i].t <= longint'(cycle) && !fwd_blocked(held[i].f)) begin
        answer_fwd(held[i].f);
        held.delete(i);
        i--;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  function automatic void finish(int txn);
    for (int w = 0; w < WORDS; w++) begin
      longint key = k(out[txn].laddr, w);
      if (out[txn].wmask[w] && out_words.exists(key)) begin
        out_words[key]--;
        if (out_words[key] <= 0) out_words.delete(key);
      end
    end
    out[txn].valid = 0;
    n_out--;
    busy[CLIENT]--;
  endfunction

  function automatic void clear_pend(int txn);
    for (int w = 0; w < WORDS; w++) begin
      if (out[txn].wmask[w] && pend_own.exists(
              k(out[txn].laddr, w)
          ) && pend_own[k(
              out[txn].laddr, w
          )] == txn)
        pend_own.delete(k(out[txn].laddr, w));
    end
  endfunction

  function automatic void take_rsp(flit_t f);
    bit [ 3:0] op = f[RSP_OP_LSB+:4];
    int        txn = int'(f[RSP_TXN_LSB+:8]);
    int        trk = int'(f[RSP_TRK_LSB+:6]);
    int        slice = int'(f[RSP_SLICE_LSB+:4]);
    bit [45:0] la;
    if (!out[txn].valid) begin
      fail($sformatf("client %0d response op%0d for idle txn %0d", CLIENT, op, txn));
      return;
    end
    la = out[txn].laddr;
    case (op)
      RSP_PULL: begin
        bit [31:0] val[32];
        bit [3:0] be[32];
        bit [31:0] lanes = 0;
        for (int w = 0; w < 32; w++) begin
          val[w] = out[txn].data[w];
          be[w]  = out[txn].be[w];
          if (out[txn].op == REQ_WTDATA && out[txn].amo_op == AMO_CAS && out[txn].wmask[w^4])
            lanes[w] = 1'b1;
        end
        if (out[txn].op == REQ_WB) begin
          for (int w = 0; w < WORDS; w++) begin
            be[w] = 4'hF;
            if (out[txn].wmask[w] && wb_val.exists(k(la, w))) val[w] = wb_val[k(la, w)];
          end
        end
        send_dat(DAT_PAYLOAD, slice, txn, trk, out[txn].wmask, val, be, 0, marks_of(
                 la, out[txn].wmask), lanes);
        return;
      end
      RSP_RSPO: begin
        if (out[txn].op == REQ_O) begin
          clear_pend(txn);
          bel_set_own(CLIENT, la, out[txn].wmask);
          for (int w = 0; w < WORDS; w++) begin
            if (out[txn].wmask[w]) begin
              own_val[k(la, w)] = out[txn].data[w];
              owner_write(CLIENT, la, w, out[txn].data[w]);
              mark_write(la, w, 4'hF);
            end
          end
        end
      end
      RSP_RSPWB: begin
        for (int w = 0; w < WORDS; w++) begin
          if (out[txn].wmask[w] && wb_txn.exists(k(la, w)) && wb_txn[k(la, w)] == txn) begin
            wb_val.delete(k(la, w));
            wb_txn.delete(k(la, w));
            wb_gone.delete(k(la, w));
          end
        end
        mark_tidy(la);
      end
      RSP_ERR: begin
        clear_pend(txn);
        if (out[txn].op == REQ_WB) begin
          bit [31:0] kept = 0;
          for (int w = 0; w < WORDS; w++) begin
            if (out[txn].wmask[w] && wb_txn.exists(k(la, w)) && wb_txn[k(la, w)] == txn) begin
              if (!wb_gone.exists(k(la, w))) begin
                own_val[k(la, w)] = wb_val[k(la, w)];
                kept[w] = 1'b1;
              end
              wb_val.delete(k(la, w));
              wb_txn.delete(k(la, w));
              wb_gone.delete(k(la, w));
            end
          end
          if (kept != 0) bel_set_own(CLIENT, la, kept);
          mark_tidy(la);
        end
      end
      default: ;
    endcase
    finish(txn);
  endfunction

  function automatic void take_dat(flit_t f);
    bit [ 2:0] op = f[DAT_OP_LSB+:3];
    int        txn = int'(f[DAT_TXN_LSB+:8]);
    int        chunk = int'(f[DAT_CHUNK_LSB+:2]);
    bit [ 7:0] wval = f[DAT_WVAL_LSB+:8];
    bit [45:0] la;
    if (!out[txn].valid) begin
      fail($sformatf("client %0d data op%0d for idle txn %0d", CLIENT, op, txn));
      return;
    end
    la = out[txn].laddr;
    for (int i = 0; i < 8; i++) begin
      if (wval[i]) begin
        out[txn].rx_val[chunk*8+i]  = f[DAT_DATA_LSB+32*i+:32];
        out[txn].rx_mask[chunk*8+i] = 1'b1;
      end
    end
    out[txn].rx_pois[chunk*4+:4] |= f[DAT_POISON_LSB+:4];
    if (!f[DAT_LAST_LSB]) return;
    if (out[txn].raw) begin
      finish(txn);
      return;
    end
    case (op)
      DAT_RSPS: begin
        if (!out[txn].noinstall && out[txn].rx_mask == line_mask() && out[txn].rx_pois == 0) begin
          for (int w = 0; w < WORDS; w++) begin
            s_val[longint'(la)][w] = out[txn].rx_val[w];
            local_read(CLIENT, la, w, out[txn].rx_val[w], "installed S");
          end
          bel_set_s(CLIENT, la);
        end
      end
      DAT_RSPODATA: begin
        clear_pend(txn);
        bel_set_own(CLIENT, la, out[txn].wmask);
        for (int w = 0; w < WORDS; w++) begin
          if (out[txn].wmask[w]) begin
            own_val[k(la, w)] = out[txn].rx_val[w];
            local_read(CLIENT, la, w, out[txn].rx_val[w], "installed O");
            if (out[txn].rx_pois[w/2]) mark_set(la, w);
          end
        end
      end
      default: ;
    endcase
    finish(txn);
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic bit word_busy(bit [45:0] la, int w);
    if (pend_own.exists(k(la, w)) || wb_txn.exists(k(la, w))) return 1;
    return 0;
  endfunction

  function automatic bit any_out_on(bit [45:0] la, bit [31:0] m);
    for (int t = 0; t < 256; t++)
    if (out[t].valid && out[t].laddr == la && (out[t].wmask & m) != 0) return 1;
    return 0;
  endfunction

  function automatic int new_txn(bit [2:0] op, bit [45:0] la, bit [31:0] m, cmd_t c);
    int t = -1;
    for (int i = 0; i < 256; i++) begin
      int j = (next_txn + i) % 256;
      if (t < 0 && !out[j].valid) t = j;
    end
    next_txn = (t + 1) % 256;
    out[t].valid = 1;
    out[t].op = op;
    out[t].laddr = la;
    out[t].wmask = m;
    out[t].amo_op = c.amo_op;
    out[t].amo_size = c.amo_size;
    out[t].noinstall = 0;
    out[t].raw = 0;
    out[t].rx_mask = 0;
    out[t].rx_pois = 0;
    for (int w = 0; w < 32; w++) begin
      out[t].data[w] = c.data[w];
      out[t].be[w]   = c.be[w];
    end
    for (int w = 0; w < WORDS; w++)
    if (m[w]) out_words[k(la, w)] = out_words.exists(k(la, w)) ? out_words[k(la, w)] + 1 : 1;
    n_out++;
    busy[CLIENT]++;
    issued[CLIENT]++;
    return t;
  endfunction

  // A line-granular owner names every word of the line in each ReqO and
  // ReqO+data (rule 13 of section 7). It also writes back whole lines, so it
  // never keeps part of a line that a later ReqO would have to leave out.
  function automatic bit whole_lines();
    return cfg_line_owners[CLIENT] && !part_line_owner[CLIENT];
  endfunction

  // returns 1 when the command was consumed
  function automatic bit run_cmd(cmd_t c);
    bit [45:0] la = c.laddr;
    bit [31:0] m = c.wmask & line_mask();
    bit [31:0] owned = 0, rest;
    int t;
    if (whole_lines() && c.kind inside {CMD_OWN, CMD_OWN_DATA, CMD_WB, CMD_EVICT}) m = line_mask();
    for (int w = 0; w < WORDS; w++) if (m[w] && own_val.exists(k(la, w))) owned[w] = 1;
    rest = m & ~owned;

    case (c.kind)
      CMD_RAW: begin
        flit_t f;
        if (n_out >= int'(knob_max_out[CLIENT])) return 0;
        t = new_txn(c.raw_op, la, c.wmask, c);
        out[t].raw = 1;
        f = make_req(
            c.raw_op,
            c.raw_gran,
            c.wmask,
            la,
            (c.raw_src >= 0) ? c.raw_src : CLIENT,
            t,
            c.amo_op,
            c.amo_size
        );
        if (c.raw_op == REQ_WB) wbq_q.push_back(f);
        else req_q.push_back(f);
        // a request under another source is answered to that source
        if (c.raw_src >= 0 && c.raw_src != CLIENT) finish(t);
        return 1;
      end
      CMD_FENCE: return (n_out == 0);
      CMD_DROP_S: begin
        drop_s(la);
        return 1;
      end
      CMD_LOCAL_WR: begin
        for (int w = 0; w < WORDS; w++) begin
          if (owned[w]) begin
            own_val[k(la, w)] = be_merge(own_val[k(la, w)], c.data[w], c.be[w]);
            owner_write(CLIENT, la, w, own_val[k(la, w)]);
            mark_write(la, w, c.be[w]);
          end
        end
        return 1;
      end
      default:   ;
    endcase

    for (int w = 0; w < WORDS; w++) if (m[w] && word_busy(la, w)) return 0;
    if (n_out >= int'(knob_max_out[CLIENT])) return 0;

    case (c.kind)
      CMD_READ: begin
        for (int w = 0; w < WORDS; w++) begin
          if (owned[w]) local_read(CLIENT, la, w, own_val[k(la, w)], "owned");
          else if (m[w] && s_val.exists(longint'(la))) begin
            local_read(CLIENT, la, w, s_val[longint'(la)][w], "S");
            rest[w] = 0;
          end
        end
        if (rest != 0) begin
          t = new_txn(REQ_V, la, rest, c);
          send_req(t);
        end
      end
      CMD_SHARE: begin
        if (own_line(la) != 0) return 1;
        if (any_out_on(la, line_mask())) return 0;
        drop_s(la);
        t = new_txn(REQ_S, la, line_mask(), c);
        send_req(t);
      end
      CMD_WRITE, CMD_AMO: begin
        if (c.kind == CMD_AMO) begin
          if (owned != 0) begin
            local_amo(c, owned);
            return 1;
          end
        end else begin
          for (int w = 0; w < WORDS; w++) begin
            if (owned[w]) begin
              own_val[k(la, w)] = be_merge(own_val[k(la, w)], c.data[w], c.be[w]);
              owner_write(CLIENT, la, w, own_val[k(la, w)]);
              mark_write(la, w, c.be[w]);
            end
          end
        end
        if (rest != 0) begin
          drop_s(la);
          t = new_txn(c.kind == CMD_AMO ? REQ_WTDATA : REQ_WT, la, rest, c);
          send_req(t);
        end
      end
      CMD_OWN, CMD_OWN_DATA: begin
        if (rest == 0) return 1;
        if (any_out_on(la, rest)) return 0;
        if (rest != line_mask() || c.kind == CMD_OWN) drop_s(la);
        else if (s_val.exists(longint'(la))) begin
          s_val.delete(longint'(la));
          bel_clr_s(CLIENT, la);
        end
        t = new_txn(c.kind == CMD_OWN ? REQ_O : REQ_ODATA, la, rest, c);
        for (int w = 0; w < WORDS; w++) if (rest[w]) pend_own[k(la, w)] = t;
        send_req(t);
      end
      CMD_WB, CMD_EVICT: begin
        if (owned == 0) return 1;
        if (any_out_on(la, owned)) return 0;
        t = new_txn(REQ_WB, la, owned, c);
        for (int w = 0; w < WORDS; w++) begin
          if (owned[w]) begin
            wb_val[k(la, w)] = own_val[k(la, w)];
            wb_txn[k(la, w)] = t;
            own_val.delete(k(la, w));
          end
        end
        bel_clr_own(CLIENT, la, owned);
        send_req(t);
      end
      default: ;
    endcase
    return 1;
  endfunction

  function automatic bit [31:0] own_line(bit [45:0] la);
    bit [31:0] m = 0;
    for (int w = 0; w < WORDS; w++) if (own_val.exists(k(la, w))) m[w] = 1;
    return m;
  endfunction

  function automatic void local_amo(cmd_t c, bit [31:0] owned);
    bit [45:0] la = c.laddr;
    int w0 = -1;
    bit [63:0] old = 0, opd = 0, cmp = 0, nv;
    for (int w = 0; w < WORDS; w++) if (owned[w] && w0 < 0) w0 = w;
    if (c.amo_size == AMO_SIZE_64 && (!owned[w0+1] || w0[0])) return;
    old[31:0] = own_val[k(la, w0)];
    opd[31:0] = c.data[w0];
    cmp[31:0] = c.data[w0^4];
    if (c.amo_size == AMO_SIZE_64) begin
      old[63:32] = own_val[k(la, w0+1)];
      opd[63:32] = c.data[w0+1];
      cmp[63:32] = c.data[(w0+1)^4];
    end
    local_read(CLIENT, la, w0, old[31:0], "owned atomic");
    nv = amo_apply(c.amo_op, c.amo_size, old, opd, cmp);
    own_val[k(la, w0)] = nv[31:0];
    owner_write(CLIENT, la, w0, nv[31:0]);
    if (c.amo_size == AMO_SIZE_64) begin
      own_val[k(la, w0+1)] = nv[63:32];
      owner_write(CLIENT, la, w0 + 1, nv[63:32]);
    end
  endfunction

  // flush: write back every owned word, one ReqWB per line
  function automatic void flush_all();
    bit [31:0] lines[longint];
    foreach (own_val[key]) begin
      longint la = key >> 5;
      lines[la] = (lines.exists(la) ? lines[la] : 0) | (32'd1 << (key & 31));
    end
    foreach (lines[la]) begin
      cmd_t c = cmd_new(rng, CMD_WB, 46'(la), lines[la]);
      cmd_q[CLIENT].push_front(c);
    end
  endfunction

endclass
