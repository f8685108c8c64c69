// ============================================================================
// shn_tb_axi_mem.sv : AXI4 memory with stalls, reordering and errors
// ============================================================================

module shn_tb_axi_mem #(
    parameter int SLICE       = 0,
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_BYTES  = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [            5:0] awid,
    input  logic [PADDR_WIDTH-1:0] awaddr,
    input  logic [            7:0] awlen,
    input  logic [            2:0] awsize,
    input  logic [            1:0] awburst,
    input  logic                   wvalid,
    output logic                   wready,
    input  logic [          255:0] wdata,
    input  logic [           31:0] wstrb,
    input  logic                   wlast,
    input  logic [            3:0] wuser,
    output logic                   bvalid,
    input  logic                   bready,
    output logic [            5:0] bid,
    output logic [            1:0] bresp,
    input  logic                   arvalid,
    output logic                   arready,
    input  logic [            5:0] arid,
    input  logic [PADDR_WIDTH-1:0] araddr,
    input  logic [            7:0] arlen,
    input  logic [            2:0] arsize,
    input  logic [            1:0] arburst,
    output logic                   rvalid,
    input  logic                   rready,
    output logic [            5:0] rid,
    output logic [          255:0] rdata,
    output logic [            1:0] rresp,
    output logic                   rlast,
    output logic [            3:0] ruser
);

  import shn_tb_pkg::*;

  localparam int LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam int BEATS = LINE_BYTES / 32;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  // A percentage of -1 follows ready_pct, and a wr_jitter of -1 follows
  // jitter. Every knob may be changed while traffic runs.

  int unsigned           rd_lat = 20;
  int unsigned           wr_lat = 10;
  int unsigned           jitter = 8;
  int                    wr_jitter = -1;
  int unsigned           ready_pct = 80;
  int                    ar_ready_pct = -1;
  int                    aw_ready_pct = -1;
  int                    w_ready_pct = -1;
  int                    r_valid_pct = -1;
  int                    b_valid_pct = -1;
  bit                    w_toggle = 0;
  bit                    interleave = 0;
  bit                    in_order = 0;
  bit                    b_hold = 0;
  bit              [1:0] rerr_resp = AXI_RESP_SLVERR;
  bit              [1:0] werr_resp = AXI_RESP_SLVERR;
  bit                    rerr_garbage = 0;
  bit                    use_urandom = 0;

  // statistics
  longint unsigned       rd_bursts = 0;
  longint unsigned       rd_beats = 0;
  longint unsigned       wr_bursts = 0;
  int unsigned           rd_out = 0;
  int unsigned           rd_out_max = 0;

  initial begin
    void'($value$plusargs("axi_rd_lat=%d", rd_lat));
    void'($value$plusargs("axi_wr_lat=%d", wr_lat));
    void'($value$plusargs("axi_jitter=%d", jitter));
    void'($value$plusargs("axi_ready=%d", ready_pct));
    void'($value$plusargs("axi_interleave=%d", interleave));
    void'($value$plusargs("axi_w_toggle=%d", w_toggle));
  end

  // ---------------------------------------------------------------------------
  // Random draws
  // ---------------------------------------------------------------------------
  // The unit testbenches draw from $urandom, so that their Verilator seed
  // varies the memory as well.

  rand_stream rng = new($sformatf("axi%0d", SLICE));

  function automatic int unsigned draw_range(int unsigned bound);
    if (use_urandom) return $urandom_range(bound);
    return rng.range(bound);
  endfunction

  function automatic bit draw_chance(int unsigned pct);
    if (use_urandom) return $urandom_range(99) < pct;
    return rng.chance(pct);
  endfunction

  function automatic bit draw_ready(int pct);
    return draw_chance((pct < 0) ? ready_pct : int'(pct));
  endfunction

  function automatic bit [31:0] draw_word();
    if (use_urandom) return $urandom;
    return rng.next();
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------

  function automatic bit [255:0] peek_data(longint beat);
    return mem_beat(beat);
  endfunction

  function automatic bit [3:0] peek_poison(longint beat);
    return axi_pois.exists(beat) ? axi_pois[beat] : 4'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  typedef struct {
    int     id;
    longint beat0;
    int     len;
    int     sent;
    longint t;
  } rd_t;
  rd_t rd_q[$];
  int rd_cur = -1;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  typedef struct {
    int     id;
    longint beat0;
    int     len;
  } aw_t;
  aw_t aw_q[$];
  typedef struct {
    bit [255:0] d;
    bit [31:0]  s;
    bit [3:0]   u;
    bit         l;
  } wb_t;
  wb_t w_q[$];
  typedef struct {
    int       id;
    bit [1:0] resp;
    longint   t;
    longint   line;
  } b_t;
  b_t b_q[$];
  int pend_wr[longint];

  // A burst may be picked once its time has come. In order, only the oldest
  // one may, and a write response also waits for older ones of its ID.
  function automatic bit rd_ready(int i);
    return rd_q[i].t <= longint'(cycle) && (!in_order || i == 0);
  endfunction

  function automatic bit b_ready(int i);
    if (b_q[i].t > longint'(cycle) || (in_order && i != 0)) return 0;
    for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) return 0;
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      rlast   <= 0;
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      pend_wr.delete();
      rd_cur = -1;
      rd_out = 0;
      axi_wr_open[SLICE] = 0;
    end else begin

      // read address
      if (arvalid && arready) begin
        rd_t r;
        automatic longint line = longint'(araddr >> LINE_SHIFT);
        if (arsize != 3'd5 || arburst != 2'b01 || int'(arlen) != BEATS - 1 ||
            araddr[LINE_SHIFT-1:0] != 0)
          fail(
              $sformatf(
              "axi%0d AR size %0d burst %0d len %0d addr %0h", SLICE, arsize, arburst, arlen, araddr
              ));
        if (pend_wr.exists(line))
          fail($sformatf("axi%0d read of line %0h while its write is outstanding", SLICE, line));
        foreach (rd_q[i])
        if (rd_q[i].id == int'(arid))
          fail($sformatf("axi%0d second read on ID %0d in flight", SLICE, arid));
        r.id = int'(arid);
        r.beat0 = longint'(araddr >> 5);
        r.len = int'(arlen) + 1;
        r.sent = 0;
        // the beat is registered, so it is scheduled one cycle early to be
        // sampled rd_lat cycles after the AR handshake
        r.t = longint'(cycle) + longint'(rd_lat) - 1 + longint'(draw_range(jitter));
        rd_q.push_back(r);
        if (cfg_verbose) $display("[%0d] axi%0d AR id %0d addr %0h", cycle, SLICE, arid, araddr);
        rd_bursts++;
        axi_rd_count[line] = axi_rd_count.exists(line) ? axi_rd_count[line] + 1 : 1;
        victim_fill(SLICE, 46'(line));
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
      end
      arready <= draw_ready(ar_ready_pct);

      // read data
      if (rvalid && rready) begin
        rd_beats++;
        rd_q[rd_cur].sent++;
        if (rd_q[rd_cur].sent == rd_q[rd_cur].len) begin
          rd_q.delete(rd_cur);
          rd_out--;
          rd_cur = -1;
        end else if (interleave) begin
          rd_cur = -1;
        end
      end
      if (!rvalid || rready) begin
        automatic int pick = rd_cur;
        automatic
        int
        valid_pct = (r_valid_pct < 0) ? int'(ready_pct + (100 - ready_pct) / 2) : r_valid_pct;
        if (pick < 0) begin
          automatic int ready[$];
          foreach (rd_q[i]) if (rd_ready(i)) ready.push_back(i);
          if (ready.size() > 0) pick = in_order ? ready[0] : ready[draw_range(ready.size()-1)];
        end
        if (pick >= 0 && draw_chance(valid_pct)) begin
          automatic longint b = rd_q[pick].beat0 + longint'(rd_q[pick].sent);
          automatic longint line = b >> (LINE_SHIFT - 5);
          automatic bit err = axi_rerr.exists(line) && axi_rerr[line][rd_q[pick].sent];
          rd_cur = pick;
          rvalid <= 1;
          rid    <= 6'(rd_q[pick].id);
          rresp  <= err ? rerr_resp : AXI_RESP_OKAY;
          rlast  <= (rd_q[pick].sent + 1 == rd_q[pick].len);
          if (err && rerr_garbage) begin
            automatic bit [255:0] junk;
            for (int i = 0; i < 8; i++) junk[32*i+:32] = draw_word();
            rdata <= junk;
            ruser <= 4'(draw_word());
          end else begin
            rdata <= mem_beat(b);
            ruser <= axi_pois.exists(b) ? axi_pois[b] : 4'd0;
          end
        end else begin
          rvalid <= 0;
          if (rd_cur >= 0 && pick < 0) rd_cur = -1;
        end
      end

      // write address and data
      if (awvalid && awready) begin
        aw_t a;
        automatic longint line = longint'(awaddr >> LINE_SHIFT);
        if (awsize != 3'd5 || awburst != 2'b01 || int'(awlen) != BEATS - 1 ||
            awaddr[LINE_SHIFT-1:0] != 0)
          fail(
              $sformatf(
              "axi%0d AW size %0d burst %0d len %0d addr %0h", SLICE, awsize, awburst, awlen, awaddr
              ));
        a.id = int'(awid);
        a.beat0 = longint'(awaddr >> 5);
        a.len = int'(awlen) + 1;
        aw_q.push_back(a);
        if (cfg_verbose) $display("[%0d] axi%0d AW id %0d addr %0h", cycle, SLICE, awid, awaddr);
        pend_wr[line] = pend_wr.exists(line) ? pend_wr[line] + 1 : 1;
        wr_bursts++;
        axi_wr_open[SLICE]++;
      end
      if (wvalid && wready) begin
        wb_t x;
        x.d = wdata;
        x.s = wstrb;
        x.u = wuser;
        x.l = wlast;
        w_q.push_back(x);
      end
      awready <= draw_ready(aw_ready_pct);
      if (w_toggle) wready <= !wready;
      else wready <= draw_ready(w_ready_pct);

      // complete a burst once all its beats are here
      if (aw_q.size() > 0 && w_q.size() >= aw_q[0].len) begin
        automatic aw_t a = aw_q.pop_front();
        automatic int unsigned b_jitter = (wr_jitter < 0) ? jitter : int'(wr_jitter);
        b_t bb;
        automatic longint line = a.beat0 >> (LINE_SHIFT - 5);
        for (int i = 0; i < a.len; i++) begin
          automatic wb_t x = w_q.pop_front();
          automatic bit [255:0] d = mem_beat(a.beat0 + i);
          if (x.l != (i == a.len - 1))
            fail($sformatf("axi%0d WLAST on beat %0d of %0d", SLICE, i, a.len));
          for (int k = 0; k < 32; k++) if (x.s[k]) d[8*k+:8] = x.d[8*k+:8];
          if (!axi_werr.exists(line)) begin
            axi_mem[a.beat0+i]  = d;
            axi_pois[a.beat0+i] = x.u;
          end
        end
        axi_wr_count[line] = axi_wr_count.exists(line) ? axi_wr_count[line] + 1 : 1;
        if (own_vote_void.num() > 0) vote_void_written(46'(line));
        bb.id = a.id;
        bb.resp = axi_werr.exists(line) ? werr_resp : AXI_RESP_OKAY;
        bb.t = longint'(cycle) + longint'(wr_lat) + longint'(draw_range(b_jitter));
        bb.line = line;
        b_q.push_back(bb);
      end

      // write response, any ready one
      if (bvalid && bready) begin
        bvalid <= 0;
        axi_wr_open[SLICE]--;
      end
      if (!bvalid || bready) begin
        automatic int ready[$];
        foreach (b_q[i]) if (b_ready(i)) ready.push_back(i);
        if (ready.size() > 0 && !b_hold && draw_ready(b_valid_pct)) begin
          automatic int k = in_order ? ready[0] : ready[draw_range(ready.size()-1)];
          bvalid <= 1;
          bid    <= 6'(b_q[k].id);
          bresp  <= b_q[k].resp;
          if (pend_wr.exists(b_q[k].line)) begin
            pend_wr[b_q[k].line]--;
            if (pend_wr[b_q[k].line] == 0) pend_wr.delete(b_q[k].line);
          end
          b_q.delete(k);
        end
      end
    end
  end

endmodule
