// ============================================================================
// shn_tb_gpu.sv : self-invalidating GPU L1 model behind shn_gpu_tu
// ============================================================================

module shn_tb_gpu #(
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

  rand_stream rng = new($sformatf("gpu%0d", CLIENT));

  localparam int WORDS = LINE_BYTES / 4;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam int LADDR_W = PADDR_WIDTH - LINE_SHIFT;

  localparam [2:0] OP_LOAD = 3'd0, OP_STORE = 3'd1, OP_ATOMIC = 3'd2, OP_ACQUIRE = 3'd3, OP_RELEASE = 3'd4;

  // ---------------------------------------------------------------------------
  // Translation unit
  // ---------------------------------------------------------------------------
  logic                  l1_acc_valid;
  logic                  l1_acc_ready;
  logic [           2:0] l1_acc_op;
  logic [   LADDR_W-1:0] l1_acc_laddr;
  logic [     WORDS-1:0] l1_acc_wmask;
  logic [LINE_BYTES-1:0] l1_acc_be;
  logic [    LINE_W-1:0] l1_acc_data;
  logic [           2:0] l1_acc_amo_op;
  logic                  l1_acc_amo_size;
  logic [           7:0] l1_acc_id;
  logic                  l1_rsp_valid;
  logic [           7:0] l1_rsp_id;
  logic [           2:0] l1_rsp_op;
  logic [    LINE_W-1:0] l1_rsp_data;
  logic [     WORDS-1:0] l1_rsp_wmask;
  logic                  l1_rsp_install;
  logic                  l1_rsp_err;
  logic                  l1_rsp_poison;
  logic                  l1_inv_valid;
  logic                  l1_inv_ready;
  // quiesce request before a reset of this client alone
  bit                    quiesce = 0;
  logic                  quiet;

  shn_gpu_tu #(
      .CLIENT_ID  (CLIENT),
      .NUM_SLICES (NUM_SLICES),
      .LINE_BYTES (LINE_BYTES),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_tu (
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
      .gtu_proto_err  (proto_err),
      .gtu_quiesce    (quiesce),
      .gtu_quiet      (quiet),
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
  // L1 state: V copies only
  // ---------------------------------------------------------------------------
  bit [31:0] vmask[longint];
  bit [31:0] vdata[longint] [32];

  typedef struct {
    bit       valid;
    bit [2:0] op;
    cmd_t     c;
    longint   t;
    longint   t_acq;
  } acc_t;
  acc_t acc[256];
  acc_t pend[$];
  int next_id = 0;
  int n_out = 0;
  int unsigned max_out = 24;
  int unsigned inv_ready_pct = 70;
  bit cache_en = 1;

  // statistics for the atomic-rate target
  longint unsigned n_amo_rsp = 0;

  // test hook: a log of the responses the L1 sees
  typedef struct {
    longint          t;
    bit [2:0]        op;
    bit [7:0]        id;
    bit [45:0]       laddr;
    bit              err;
    bit              poison;
    bit              install;
    bit [LINE_W-1:0] data;
  } seen_t;
  seen_t seen_q [$];
  bit    log_en = 0;

  function automatic bit [2:0] op_of(int kind);
    case (kind)
      CMD_READ:    return OP_LOAD;
      CMD_WRITE:   return OP_STORE;
      CMD_AMO:     return OP_ATOMIC;
      CMD_ACQUIRE: return OP_ACQUIRE;
      default:     return OP_RELEASE;
    endcase
  endfunction

  function automatic bit run_cmd(cmd_t c);
    acc_t a;
    longint key = longint'(c.laddr);
    bit [31:0] m = c.wmask & line_mask();
    case (c.kind)
      CMD_FENCE: return n_out == 0 && pend.size() == 0;
      CMD_READ: begin
        if (cache_en && vmask.exists(key) && (vmask[key] & m) == m) return 1;
      end
      CMD_WRITE, CMD_AMO: begin
        if (vmask.exists(key)) vmask[key] &= ~m;
      end
      CMD_ACQUIRE, CMD_RELEASE: ;
      default: return 1;
    endcase
    if (n_out + pend.size() >= int'(max_out)) return 0;
    a.valid = 1;
    a.op = op_of(c.kind);
    a.c = c;
    a.c.wmask = m;
    a.t = longint'(cycle);
    pend.push_back(a);
    busy[CLIENT]++;
    issued[CLIENT]++;
    return 1;
  endfunction

  function automatic void take_rsp();
    int id = int'(l1_rsp_id);
    acc_t a;
    longint key;
    if (!acc[id].valid) begin
      fail($sformatf("GPU client %0d response for idle id %0d", CLIENT, id));
      return;
    end
    a   = acc[id];
    key = longint'(a.c.laddr);
    if (log_en) begin
      seen_t e;
      e.t = longint'(cycle);
      e.op = l1_rsp_op;
      e.id = l1_rsp_id;
      e.laddr = a.c.laddr;
      e.err = l1_rsp_err;
      e.poison = l1_rsp_poison;
      e.install = l1_rsp_install;
      e.data = l1_rsp_data;
      seen_q.push_back(e);
    end
    acc[id].valid = 0;
    n_out--;
    busy[CLIENT]--;
    if (l1_rsp_op != a.op)
      fail($sformatf("GPU client %0d response op %0d to access op %0d", CLIENT, l1_rsp_op, a.op));
    if (l1_rsp_err) return;
    case (a.op)
      OP_LOAD, OP_ATOMIC: begin
        // a load taken before an acquire may return what held before it
        longint t0 = (a.op == OP_ATOMIC) ? a.t : a.t_acq;
        if (a.op == OP_LOAD && l1_rsp_wmask != a.c.wmask[WORDS-1:0] && (l1_rsp_wmask & a.c.wmask[WORDS-1:0]) != a.c.wmask[WORDS-1:0])
          fail($sformatf(
               "GPU client %0d load response words %0h, asked %0h", CLIENT, l1_rsp_wmask, a.c.wmask
               ));
        for (int w = 0; w < WORDS; w++) begin
          if (a.c.wmask[w] && !l1_rsp_poison) begin
            bit [31:0] v = l1_rsp_data[32*w+:32];
            checks++;
            if (!hist_ok(a.c.laddr, w, v, t0))
              fail($sformatf(
                   "GPU client %0d %s line %0h word %0d = %08h, never current since cycle %0d",
                   CLIENT,
                   a.op == OP_LOAD ? "load" : "atomic",
                   a.c.laddr,
                   w,
                   v,
                   t0
                   ));
          end
        end
        if (a.op == OP_ATOMIC) n_amo_rsp++;
        if (a.op == OP_LOAD && l1_rsp_install && !l1_rsp_poison && cache_en) begin
          if (!vmask.exists(key)) vmask[key] = 0;
          for (int w = 0; w < WORDS; w++) begin
            if (l1_rsp_wmask[w]) begin
              vmask[key][w] = 1'b1;
              vdata[key][w] = l1_rsp_data[32*w+:32];
            end
          end
        end
      end
      OP_ACQUIRE: last_acquire[CLIENT] = longint'(a.t);
      default: ;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_acc_valid <= 0;
      l1_inv_ready <= 0;
      vmask.delete();
      vdata.delete();
      pend.delete();
      for (int i = 0; i < 256; i++) acc[i].valid = 0;
      n_out = 0;
      busy[CLIENT] = 0;
    end else begin
      if (l1_rsp_valid) take_rsp();
      if (l1_inv_valid && l1_inv_ready) begin
        vmask.delete();
        vdata.delete();
      end
      l1_inv_ready <= rng.chance(inv_ready_pct);

      if (l1_acc_valid && l1_acc_ready) begin
        acc[int'(l1_acc_id)] = pend.pop_front();
        acc[int'(l1_acc_id)].t = longint'(cycle);
        acc[int'(l1_acc_id)].t_acq = longint'(last_acquire[CLIENT]);
        n_out++;
        l1_acc_valid <= 0;
      end

      if (cmd_ready(CLIENT)) begin
        if (cmd_q[CLIENT][0].kind == CMD_FLUSH) begin
          cmd_q[CLIENT][0].kind = CMD_RELEASE;
        end
        if (run_cmd(cmd_q[CLIENT][0])) void'(cmd_q[CLIENT].pop_front());
      end

      if ((!l1_acc_valid || l1_acc_ready) && pend.size() > 0 && !(l1_acc_valid && l1_acc_ready)) begin
        automatic int id = -1;
        bit [LINE_W-1:0] d;
        bit [LINE_BYTES-1:0] be;
        for (int i = 0; i < 256 && id < 0; i++)
        if (!acc[(next_id+i)%256].valid) id = (next_id + i) % 256;
        next_id = (id + 1) % 256;
        for (int w = 0; w < WORDS; w++) begin
          d[32*w+:32] = pend[0].c.data[w];
          be[4*w+:4]  = pend[0].c.wmask[w] ? pend[0].c.be[w] : 4'h0;
        end
        l1_acc_valid    <= 1;
        l1_acc_op       <= pend[0].op;
        l1_acc_laddr    <= LADDR_W'(pend[0].c.laddr);
        l1_acc_wmask    <= pend[0].c.wmask[WORDS-1:0];
        l1_acc_be       <= be;
        l1_acc_data     <= d;
        l1_acc_amo_op   <= pend[0].c.amo_op;
        l1_acc_amo_size <= pend[0].c.amo_size;
        l1_acc_id       <= 8'(id);
      end
    end
  end

endmodule
