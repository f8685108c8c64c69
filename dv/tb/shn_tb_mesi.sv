// ============================================================================
// shn_tb_mesi.sv : MESI L1 model behind shn_mesi_tu
// ============================================================================

module shn_tb_mesi #(
    parameter int CLIENT      = 0,
    parameter int NUM_SLICES  = 1,
    parameter int LINE_BYTES  = 64,
    parameter int PADDR_WIDTH = 48
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         lnk_rdy_o,
    input  logic         lnk_rdy_i,
    output logic         lnk_req_valid,
    output logic [ 98:0] lnk_req_flit,
    input  logic         lnk_req_crd_gen,
    input  logic         lnk_req_crd_wb,
    output logic         lnk_rspo_valid,
    output logic [ 62:0] lnk_rspo_flit,
    input  logic         lnk_rspo_crd,
    output logic         lnk_dato_valid,
    output logic [329:0] lnk_dato_flit,
    input  logic         lnk_dato_crd,
    input  logic         lnk_fwd_valid,
    input  logic [ 95:0] lnk_fwd_flit,
    output logic         lnk_fwd_crd,
    input  logic         lnk_rspi_valid,
    input  logic [ 62:0] lnk_rspi_flit,
    output logic         lnk_rspi_crd,
    input  logic         lnk_dati_valid,
    input  logic [329:0] lnk_dati_flit,
    output logic         lnk_dati_crd,
    output logic         proto_err
);

  import shn_tb_pkg::*;

  rand_stream rng = new($sformatf("mesi%0d", CLIENT));

  localparam int WORDS = LINE_BYTES / 4;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam int LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam int GRANULES = LINE_BYTES / 8;

  localparam [1:0] OP_GETS = 2'd0, OP_GETM = 2'd1, OP_UPGRADE = 2'd2, OP_PUTM = 2'd3;
  localparam [1:0] RSP_S = 2'd0, RSP_M = 2'd1, RSP_PUT = 2'd2;
  localparam [1:0] SNP_INV = 2'd0, SNP_READ = 2'd1, SNP_DOWN = 2'd2, SNP_TAKE = 2'd3;

  // ---------------------------------------------------------------------------
  // Translation unit
  // ---------------------------------------------------------------------------
  logic                l1_req_valid;
  logic                l1_req_ready;
  logic [         1:0] l1_req_op;
  logic [ LADDR_W-1:0] l1_req_laddr;
  logic [         7:0] l1_req_id;
  logic [  LINE_W-1:0] l1_req_data;
  logic [GRANULES-1:0] l1_req_poison;
  logic                l1_rsp_valid;
  logic [         7:0] l1_rsp_id;
  logic [         1:0] l1_rsp_op;
  logic [  LINE_W-1:0] l1_rsp_data;
  logic                l1_rsp_install;
  logic                l1_rsp_err;
  logic [GRANULES-1:0] l1_rsp_poison;
  logic                l1_snp_valid;
  logic                l1_snp_ready;
  logic [         1:0] l1_snp_op;
  logic [ LADDR_W-1:0] l1_snp_laddr;
  logic                l1_sna_valid;
  logic                l1_sna_had;
  logic [  LINE_W-1:0] l1_sna_data;
  logic [GRANULES-1:0] l1_sna_poison;
  // quiesce request before a reset of this client alone
  bit                  quiesce = 0;
  logic                quiet;

  shn_mesi_tu #(
      .CLIENT_ID  (CLIENT),
      .NUM_SLICES (NUM_SLICES),
      .LINE_BYTES (LINE_BYTES),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_tu (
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
      .mtu_proto_err  (proto_err),
      .mtu_quiesce    (quiesce),
      .mtu_quiet      (quiet),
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
  // L1 state
  // ---------------------------------------------------------------------------
  localparam int ST_S = 1, ST_M = 2;
  int        st   [longint];
  bit [31:0] data [longint] [32];
  bit [15:0] marks[longint];

  typedef struct {
    bit        valid;
    bit [1:0]  op;
    bit [45:0] laddr;
    cmd_t      c;
    longint    t;
  } req_t;
  req_t        req                [256];
  int          line_busy          [longint];
  req_t        pend               [  $];
  int          next_id = 0;
  int          n_out = 0;
  int unsigned snp_ready_pct = 80;
  int unsigned max_out = 4;

  // test hooks: a log of what the L1 sees, and a longer snoop answer time
  typedef struct {
    longint          t;
    int              kind;
    bit [1:0]        op;
    bit [7:0]        id;
    bit [45:0]       laddr;
    bit              err;
    bit              poison;
    bit              install;
    bit [LINE_W-1:0] data;
  } seen_t;
  localparam int SEEN_RSP = 0, SEEN_SNP = 1, SEEN_REQ = 2, SEEN_OFFER = 3;
  seen_t       seen_q            [$];
  bit          log_en = 0;
  int unsigned sna_extra = 0;
  // present the next request of a line while its PutM is outstanding
  bit          reissue_early = 0;

  typedef struct {
    bit        had;
    bit [31:0] d[32];
    bit [15:0] p;
    longint    t;
  } sna_t;
  sna_t sna_q[$];

  function automatic bit [LINE_W-1:0] pack(bit [31:0] d[32]);
    bit [LINE_W-1:0] x;
    for (int w = 0; w < WORDS; w++) x[32*w+:32] = d[w];
    return x;
  endfunction

  function automatic void drop_line(bit [45:0] la);
    longint key = longint'(la);
    if (!st.exists(key)) return;
    if (st[key] == ST_S) bel_clr_s(CLIENT, la);
    else bel_clr_own(CLIENT, la, line_mask());
    st.delete(key);
    data.delete(key);
    marks.delete(key);
  endfunction

  function automatic void do_write(cmd_t c);
    longint key = longint'(c.laddr);
    for (int w = 0; w < WORDS; w++) begin
      if (c.wmask[w]) begin
        if (c.kind == CMD_AMO) begin
          bit [63:0] nv = amo_apply(
              c.amo_op, AMO_SIZE_32, {32'd0, data[key][w]}, {32'd0, c.data[w]}, {32'd0, c.data[w^4]}
          );
          data[key][w] = nv[31:0];
        end else begin
          data[key][w] = be_merge(data[key][w], c.data[w], c.be[w]);
        end
        owner_write(CLIENT, c.laddr, w, data[key][w]);
      end
    end

    // a write of every byte of a granule clears its mark
    for (int g = 0; g < GRANULES; g++)
    if (c.kind != CMD_AMO && c.wmask[2*g] && c.wmask[2*g+1] && c.be[2*g] == 4'hF && c.be[2*g+1] == 4'hF)
      marks[key][g] = 1'b0;
  endfunction

  // returns 1 when the command was consumed
  function automatic bit run_cmd(cmd_t c);
    longint key = longint'(c.laddr);
    bit [1:0] op;
    req_t r;
    bit present = st.exists(key);
    if (line_busy.exists(key)) return 0;
    case (c.kind)
      CMD_FENCE: return n_out == 0 && pend.size() == 0;
      CMD_READ, CMD_SHARE: begin
        if (present) begin
          for (int w = 0; w < WORDS; w++)
          if (c.wmask[w]) local_read(CLIENT, c.laddr, w, data[key][w], st[key] == ST_M ? "M" : "S");
          return 1;
        end
        op = OP_GETS;
      end
      CMD_WRITE, CMD_AMO, CMD_OWN, CMD_OWN_DATA, CMD_LOCAL_WR: begin
        if (present && st[key] == ST_M) begin
          if (c.kind != CMD_OWN && c.kind != CMD_OWN_DATA) do_write(c);
          return 1;
        end
        if (c.kind == CMD_LOCAL_WR) return 1;
        op = present ? OP_UPGRADE : OP_GETM;
      end
      CMD_WB, CMD_EVICT, CMD_DROP_S: begin
        if (!present) return 1;
        if (st[key] == ST_S) begin
          drop_line(c.laddr);
          return 1;
        end
        if (c.kind == CMD_DROP_S) return 1;
        op = OP_PUTM;
      end
      default:   return 1;
    endcase
    if (n_out + pend.size() >= int'(max_out)) return 0;
    r.valid = 1;
    r.op = op;
    r.laddr = c.laddr;
    r.c = c;
    r.t = longint'(cycle);
    line_busy[key] = 1;
    pend.push_back(r);
    busy[CLIENT]++;
    issued[CLIENT]++;
    return 1;
  endfunction

  function automatic void flush_all();
    foreach (st[key]) begin
      cmd_t c = cmd_new(rng, CMD_EVICT, 46'(key), line_mask());
      cmd_q[CLIENT].push_front(c);
    end
  endfunction

  function automatic void take_rsp();
    int id = int'(l1_rsp_id);
    req_t r;
    longint key;
    bit [31:0] d[32];
    if (!req[id].valid) begin
      fail($sformatf("MESI client %0d response for idle id %0d", CLIENT, id));
      return;
    end
    r   = req[id];
    key = longint'(r.laddr);
    note($sformatf(
         "MESI client %0d response op%0d id %0d line %0h err %0d install %0d",
         CLIENT,
         l1_rsp_op,
         id,
         r.laddr,
         l1_rsp_err,
         l1_rsp_install
         ));
    for (int w = 0; w < 32; w++) d[w] = (w < WORDS) ? l1_rsp_data[32*w+:32] : 32'd0;
    if (log_en) begin
      seen_t e;
      e.t = longint'(cycle);
      e.kind = SEEN_RSP;
      e.op = l1_rsp_op;
      e.id = l1_rsp_id;
      e.laddr = r.laddr;
      e.err = l1_rsp_err;
      e.poison = |l1_rsp_poison;
      e.install = l1_rsp_install;
      e.data = l1_rsp_data;
      seen_q.push_back(e);
    end
    req[id].valid = 0;
    n_out--;
    busy[CLIENT]--;
    if (!(reissue_early && r.op == OP_PUTM)) line_busy.delete(key);

    // a refused PutM hands the line back, to be installed again in M when
    // no forward took it from the writeback copy
    if (l1_rsp_err && r.op == OP_PUTM && l1_rsp_op == RSP_PUT && l1_rsp_install) begin
      if (st.exists(key))
        fail($sformatf("MESI client %0d refused PutM of line %0h, which it holds again", CLIENT, key
             ));
      st[key] = ST_M;
      for (int w = 0; w < 32; w++) data[key][w] = d[w];
      marks[key] = 16'(l1_rsp_poison);
      bel_set_own(CLIENT, r.laddr, line_mask());
      for (int w = 0; w < WORDS; w++)
      if (!marks[key][w/2]) local_read(CLIENT, r.laddr, w, d[w], "returned M");
      return;
    end
    if (l1_rsp_err) return;
    case (l1_rsp_op)
      RSP_S: begin
        if (r.op != OP_GETS) fail($sformatf("MESI client %0d S response to op %0d", CLIENT, r.op));
        if (l1_rsp_install) begin
          st[key] = ST_S;
          for (int w = 0; w < 32; w++) data[key][w] = d[w];
          marks[key] = 16'(l1_rsp_poison);
          bel_set_s(CLIENT, r.laddr);
          for (int w = 0; w < WORDS; w++)
          if (!l1_rsp_poison[w/2]) local_read(CLIENT, r.laddr, w, d[w], "installed S");
        end else begin
          for (int w = 0; w < WORDS; w++)
          if (!l1_rsp_poison[w/2] && !hist_ok(r.laddr, w, d[w], r.t))
            fail($sformatf(
                 "MESI client %0d uninstalled S data line %0h word %0d = %08h never current",
                 CLIENT,
                 r.laddr,
                 w,
                 d[w]
                 ));
        end
      end
      RSP_M: begin
        if (r.op != OP_GETM && r.op != OP_UPGRADE)
          fail($sformatf("MESI client %0d M response to op %0d", CLIENT, r.op));
        if (st.exists(key) && st[key] == ST_S) bel_clr_s(CLIENT, r.laddr);
        marks[key] = 16'(l1_rsp_poison);
        st[key] = ST_M;
        for (int w = 0; w < 32; w++) data[key][w] = d[w];
        bel_set_own(CLIENT, r.laddr, line_mask());
        for (int w = 0; w < WORDS; w++) begin
          if (marks[key][w/2]) owner_write(CLIENT, r.laddr, w, d[w]);
          else local_read(CLIENT, r.laddr, w, d[w], "installed M");
        end
        if (r.c.kind == CMD_WRITE || r.c.kind == CMD_AMO) do_write(r.c);
      end
      RSP_PUT:
      if (r.op != OP_PUTM) fail($sformatf("MESI client %0d PUT response to op %0d", CLIENT, r.op));
      default: fail($sformatf("MESI client %0d response op %0d", CLIENT, l1_rsp_op));
    endcase
  endfunction

  function automatic void take_snoop();
    longint key = longint'(46'(l1_snp_laddr));
    bit [45:0] la = 46'(l1_snp_laddr);
    sna_t a;
    a.had = st.exists(key);
    a.t   = longint'(cycle) + longint'(rng.range(3)) + longint'(sna_extra);
    note($sformatf("MESI client %0d snoop op%0d line %0h, held %0d", CLIENT, l1_snp_op, la, a.had));
    if (log_en) begin
      seen_t e;
      e.t = longint'(cycle);
      e.kind = SEEN_SNP;
      e.op = l1_snp_op;
      e.id = 0;
      e.laddr = la;
      e.err = 0;
      e.poison = 0;
      e.install = a.had;
      e.data = '0;
      seen_q.push_back(e);
    end
    for (int w = 0; w < 32; w++) a.d[w] = a.had ? data[key][w] : 32'd0;
    a.p = a.had ? marks[key] : 16'd0;
    case (l1_snp_op)
      SNP_INV: begin
        if (a.had && st[key] == ST_M)
          fail($sformatf("MESI client %0d Inv snoop for M line %0h", CLIENT, la));
        drop_line(la);
      end
      SNP_READ: ;
      SNP_DOWN: begin
        if (a.had) begin
          bel_clr_own(CLIENT, la, line_mask());
          st[key] = ST_S;
          bel_set_s(CLIENT, la);
        end
      end
      SNP_TAKE: drop_line(la);
      default:  ;
    endcase
    sna_q.push_back(a);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_req_valid <= 0;
      l1_snp_ready <= 0;
      l1_sna_valid <= 0;
      st.delete();
      data.delete();
      marks.delete();
      line_busy.delete();
      pend.delete();
      sna_q.delete();
      for (int i = 0; i < 256; i++) req[i].valid = 0;
      n_out = 0;
      busy[CLIENT] = 0;
    end else begin
      if (l1_rsp_valid) take_rsp();
      if (l1_snp_valid && l1_snp_ready) take_snoop();

      // request handshake
      if (l1_req_valid && l1_req_ready) begin
        req[int'(l1_req_id)]   = pend.pop_front();
        req[int'(l1_req_id)].t = longint'(cycle);
        if (log_en) begin
          seen_t e;
          e.t = longint'(cycle);
          e.kind = SEEN_REQ;
          e.op = l1_req_op;
          e.id = l1_req_id;
          e.laddr = 46'(l1_req_laddr);
          e.err = 0;
          e.poison = 0;
          e.install = 0;
          e.data = l1_req_data;
          seen_q.push_back(e);
        end
        // the line leaves the L1 once the unit holds the writeback copy
        if (req[int'(l1_req_id)].op == OP_PUTM) begin
          drop_line(req[int'(l1_req_id)].laddr);
          if (reissue_early) line_busy.delete(longint'(req[int'(l1_req_id)].laddr));
        end
        n_out++;
        l1_req_valid <= 0;
      end

      if (cmd_ready(CLIENT)) begin
        if (cmd_q[CLIENT][0].kind == CMD_FLUSH) begin
          void'(cmd_q[CLIENT].pop_front());
          flush_all();
        end else if (run_cmd(cmd_q[CLIENT][0])) begin
          void'(cmd_q[CLIENT].pop_front());
        end
      end

      if ((!l1_req_valid || l1_req_ready) && pend.size() > 0 && !(l1_req_valid && l1_req_ready)) begin
        automatic int id = -1;
        for (int i = 0; i < 256 && id < 0; i++)
        if (!req[(next_id+i)%256].valid) id = (next_id + i) % 256;
        next_id = (id + 1) % 256;
        if (log_en) begin
          seen_t e;
          e.t = longint'(cycle);
          e.kind = SEEN_OFFER;
          e.op = pend[0].op;
          e.id = 8'(id);
          e.laddr = pend[0].laddr;
          e.err = 0;
          e.poison = 0;
          e.install = 0;
          e.data = '0;
          seen_q.push_back(e);
        end
        l1_req_valid <= 1;
        l1_req_op <= pend[0].op;
        l1_req_laddr <= LADDR_W'(pend[0].laddr);
        l1_req_id <= 8'(id);
        l1_req_data <= st.exists(
            longint'(pend[0].laddr)
        ) ? pack(
            data[longint'(pend[0].laddr)]
        ) : '0;
        l1_req_poison <= st.exists(
            longint'(pend[0].laddr)
        ) ? GRANULES'(marks[longint'(pend[0].laddr)]) : '0;
      end

      // snoop answers, in order
      l1_sna_valid <= 0;
      if (sna_q.size() > 0 && sna_q[0].t <= longint'(cycle)) begin
        automatic sna_t a = sna_q.pop_front();
        l1_sna_valid <= 1;
        l1_sna_had <= a.had;
        l1_sna_data <= pack(a.d);
        l1_sna_poison <= GRANULES'(a.p);
      end
      l1_snp_ready <= rng.chance(snp_ready_pct);
    end
  end

endmodule
