// ============================================================================
// shn_tb_axi_mem.sv : AXI4 memory model with poison and error injection
// ============================================================================

module shn_tb_axi_mem #(
    parameter PADDR_WIDTH = 48,
    parameter LINE_BYTES  = 64
) (
    input logic clk,
    input logic rst_n,

    // timing and backpressure
    input int cfg_rd_latency,
    input int cfg_rd_jitter,
    input int cfg_wr_latency,
    input int cfg_wr_jitter,
    input int cfg_ar_ready_pct,
    input int cfg_aw_ready_pct,
    input int cfg_w_ready_pct,
    input int cfg_r_valid_pct,
    input int cfg_b_valid_pct,
    input bit cfg_interleave,

    // error injection
    input bit                     cfg_rerr_en,
    input logic [PADDR_WIDTH-1:0] cfg_rerr_addr,
    input int                     cfg_rerr_beat,
    input logic [            1:0] cfg_rerr_resp,
    input bit                     cfg_werr_en,
    input logic [PADDR_WIDTH-1:0] cfg_werr_addr,
    input logic [            1:0] cfg_werr_resp,

    // AXI4 slave
    input  logic                   axi_awvalid,
    output logic                   axi_awready,
    input  logic [            5:0] axi_awid,
    input  logic [PADDR_WIDTH-1:0] axi_awaddr,
    input  logic [            7:0] axi_awlen,
    input  logic [            2:0] axi_awsize,
    input  logic [            1:0] axi_awburst,
    input  logic                   axi_wvalid,
    output logic                   axi_wready,
    input  logic [          255:0] axi_wdata,
    input  logic [           31:0] axi_wstrb,
    input  logic                   axi_wlast,
    input  logic [            3:0] axi_wuser,
    output logic                   axi_bvalid,
    input  logic                   axi_bready,
    output logic [            5:0] axi_bid,
    output logic [            1:0] axi_bresp,
    input  logic                   axi_arvalid,
    output logic                   axi_arready,
    input  logic [            5:0] axi_arid,
    input  logic [PADDR_WIDTH-1:0] axi_araddr,
    input  logic [            7:0] axi_arlen,
    input  logic [            2:0] axi_arsize,
    input  logic [            1:0] axi_arburst,
    output logic                   axi_rvalid,
    input  logic                   axi_rready,
    output logic [            5:0] axi_rid,
    output logic [          255:0] axi_rdata,
    output logic [            1:0] axi_rresp,
    output logic                   axi_rlast,
    output logic [            3:0] axi_ruser
);

  import shn_tb_miss_pkg::*;

  localparam CHUNKS = LINE_BYTES / 32;
  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;

  // ---------------------------------------------------------------------------
  // Storage, by 32-byte beat address
  // ---------------------------------------------------------------------------

  logic   [255:0] mem_data  [longint];
  logic   [  3:0] mem_poison[longint];
  int             errors;
  longint         cycle;

  function automatic logic [255:0] peek_data(input longint beat_addr);
    return mem_data.exists(beat_addr) ? mem_data[beat_addr] : init_beat(beat_addr);
  endfunction

  function automatic logic [3:0] peek_poison(input longint beat_addr);
    return mem_poison.exists(beat_addr) ? mem_poison[beat_addr] : 4'h0;
  endfunction

  task automatic protocol_error(input string what);
    errors++;
    $display("[%0t] MEM ERROR: %s", $time, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // One burst per ID is tracked. A burst becomes eligible at its ready cycle;
  // with interleave on, every beat picks a random eligible ID.

  bit     rd_active    [64];
  longint rd_addr      [64];
  int     rd_beat      [64];
  longint rd_ready     [64];
  bit     rd_cur_valid;
  int     rd_cur;

  task automatic present_read(input int id);
    longint beat_addr;
    bit     error_beat;
    beat_addr = (rd_addr[id] >> 5) + rd_beat[id];
    error_beat = cfg_rerr_en && ((rd_addr[id] >> LINE_SHIFT) == (cfg_rerr_addr >> LINE_SHIFT)) &&
        (rd_beat[id] == cfg_rerr_beat);
    axi_rvalid <= 1'b1;
    axi_rid    <= id[5:0];
    axi_rdata  <= error_beat ? random_beat() : peek_data(beat_addr);
    axi_ruser  <= error_beat ? 4'($urandom) : peek_poison(beat_addr);
    axi_rresp  <= error_beat ? cfg_rerr_resp : 2'b00;
    axi_rlast  <= (rd_beat[id] == CHUNKS - 1);
    rd_cur       = id;
    rd_cur_valid = 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      rd_cur_valid = 1'b0;
      for (int i = 0; i < 64; i++) rd_active[i] = 1'b0;
    end else begin
      if (axi_arvalid && axi_arready) begin
        if (rd_active[axi_arid]) protocol_error($sformatf("second read on ID %0d", axi_arid));
        if (axi_arlen != 8'(CHUNKS - 1) || axi_arsize != 3'd5 || axi_arburst != 2'b01 ||
            axi_araddr[LINE_SHIFT-1:0] != 0) begin
          protocol_error("AR burst is not one aligned line");
        end
        rd_active[axi_arid] = 1'b1;
        rd_addr[axi_arid] = longint'(axi_araddr);
        rd_beat[axi_arid] = 0;
        rd_ready[axi_arid] = cycle + cfg_rd_latency +
            ((cfg_rd_jitter > 0) ? $urandom_range(cfg_rd_jitter) : 0);
      end

      if (axi_rvalid && axi_rready) begin
        rd_beat[rd_cur]++;
        if (rd_beat[rd_cur] == CHUNKS) begin
          rd_active[rd_cur] = 1'b0;
          rd_cur_valid      = 1'b0;
        end
      end

      if (!axi_rvalid || axi_rready) begin
        int pick;
        int seen;
        axi_rvalid <= 1'b0;
        pick = -1;
        if (rd_cur_valid && !cfg_interleave) begin
          pick = rd_cur;
        end else begin
          seen = 0;
          for (int i = 0; i < 64; i++) begin
            if (rd_active[i] && rd_ready[i] <= cycle + 1) begin
              seen++;
              if ($urandom_range(seen - 1) == 0) pick = i;
            end
          end
        end
        if (pick >= 0 && chance(cfg_r_valid_pct)) present_read(pick);
      end

      axi_arready <= chance(cfg_ar_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // W beats may arrive before their AW. A write is committed once its AW and
  // all its beats are in; a write to the error line is not committed.

  typedef struct {
    logic [5:0] id;
    longint     addr;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [3:0]   user;
    logic [31:0]  strb;
    logic         last;
  } w_t;

  typedef struct {
    logic [5:0] id;
    logic [1:0] resp;
    longint     ready;
  } b_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int b_cur;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      b_cur = -1;
    end else begin
      if (axi_awvalid && axi_awready) begin
        if (axi_awlen != 8'(CHUNKS - 1) || axi_awsize != 3'd5 || axi_awburst != 2'b01 ||
            axi_awaddr[LINE_SHIFT-1:0] != 0) begin
          protocol_error("AW burst is not one aligned line");
        end
        aw_q.push_back('{axi_awid, longint'(axi_awaddr)});
      end
      if (axi_wvalid && axi_wready) begin
        w_q.push_back('{axi_wdata, axi_wuser, axi_wstrb, axi_wlast});
      end

      while (aw_q.size() != 0 && w_q.size() >= CHUNKS) begin
        aw_t aw;
        bit  fail;
        aw   = aw_q.pop_front();
        fail = cfg_werr_en && ((aw.addr >> LINE_SHIFT) == (cfg_werr_addr >> LINE_SHIFT));
        for (int k = 0; k < CHUNKS; k++) begin
          w_t w;
          w = w_q.pop_front();
          if (w.last != (k == CHUNKS - 1)) protocol_error("wlast on the wrong beat");
          if (w.strb != '1) protocol_error("partial WSTRB");
          if (!fail) begin
            mem_data[(aw.addr>>5)+k]   = w.data;
            mem_poison[(aw.addr>>5)+k] = w.user;
          end
        end
        b_q.push_back(
            '{aw.id, fail ? cfg_werr_resp : 2'b00,
            cycle + cfg_wr_latency + ((cfg_wr_jitter > 0) ? $urandom_range(cfg_wr_jitter) : 0)});
      end

      // responses of one ID leave in order
      if (axi_bvalid && axi_bready) begin
        b_q.delete(b_cur);
        b_cur = -1;
      end
      if (!axi_bvalid || axi_bready) begin
        int seen;
        int pick;
        axi_bvalid <= 1'b0;
        seen = 0;
        pick = -1;
        for (int i = 0; i < b_q.size(); i++) begin
          bit older;
          older = 1'b0;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
          if (!older && b_q[i].ready <= cycle + 1) begin
            seen++;
            if ($urandom_range(seen - 1) == 0) pick = i;
          end
        end
        if (pick >= 0 && chance(cfg_b_valid_pct)) begin
          axi_bvalid <= 1'b1;
          axi_bid    <= b_q[pick].id;
          axi_bresp  <= b_q[pick].resp;
          b_cur = pick;
        end
      end

      axi_awready <= chance(cfg_aw_ready_pct);
      axi_wready  <= chance(cfg_w_ready_pct);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

endmodule
