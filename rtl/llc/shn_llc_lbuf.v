// ============================================================================
// shn_llc_lbuf.v : tracker line buffers, one bank per chunk
// ============================================================================

module shn_llc_lbuf #(
    parameter NUM_TRACKERS = 48,
    parameter LINE_BYTES   = 64
) (
    clk,
    rst_n,
    lb_dpw_valid,
    lb_dpw_trk,
    lb_dpw_be,
    lb_dpw_data,
    lb_bw_valid,
    lb_bw_gnt,
    lb_bw_trk,
    lb_bw_chunk,
    lb_bw_be,
    lb_bw_data,
    lb_nw_valid,
    lb_nw_gnt,
    lb_nw_trk,
    lb_nw_chunk,
    lb_nw_be,
    lb_nw_amo,
    lb_nw_data,
    lb_nw_poison,
    lb_ra_valid,
    lb_ra_trk,
    lb_rb_valid,
    lb_rb_gnt,
    lb_rb_trk,
    lb_rdata,
    lb_amo_rdata,
    lb_amo_rpois
);

  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam LINE_W = LINE_BYTES * 8;

  localparam CHUNK_W = 256;
  localparam CHUNK_B = 32;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire lb_dpw_valid;
  input wire [TRK_W-1:0] lb_dpw_trk;
  input wire [LINE_BYTES-1:0] lb_dpw_be;
  input wire [LINE_W-1:0] lb_dpw_data;

  input wire lb_bw_valid;
  output wire lb_bw_gnt;
  input wire [TRK_W-1:0] lb_bw_trk;
  input wire [CHUNK_IDX_W-1:0] lb_bw_chunk;
  input wire [CHUNK_B-1:0] lb_bw_be;
  input wire [CHUNK_W-1:0] lb_bw_data;

  input wire lb_nw_valid;
  output wire lb_nw_gnt;
  input wire [TRK_W-1:0] lb_nw_trk;
  input wire [CHUNK_IDX_W-1:0] lb_nw_chunk;
  input wire [CHUNK_B-1:0] lb_nw_be;
  input wire lb_nw_amo;
  input wire [CHUNK_W-1:0] lb_nw_data;
  input wire [3:0] lb_nw_poison;

  input wire lb_ra_valid;
  input wire [TRK_W-1:0] lb_ra_trk;
  input wire lb_rb_valid;
  output wire lb_rb_gnt;
  input wire [TRK_W-1:0] lb_rb_trk;
  output wire [LINE_W-1:0] lb_rdata;
  output wire [CHUNK_W-1:0] lb_amo_rdata;
  output wire [3:0] lb_amo_rpois;

  // ---------------------------------------------------------------------------
  // Write arbitration per bank
  // ---------------------------------------------------------------------------
  // The data result cannot wait, so it takes every bank it writes. A fill beat
  // and a network flit share a cycle when they land in different banks.

  wire [CHUNKS-1:0] dpw_bank;
  genvar c;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_dpw_bank
      assign dpw_bank[c] = lb_dpw_valid && (lb_dpw_be[c*CHUNK_B+:CHUNK_B] != {CHUNK_B{1'b0}});
    end
  endgenerate

  wire bw_take = lb_bw_valid && !dpw_bank[lb_bw_chunk];
  wire nw_bank_busy = dpw_bank[lb_nw_chunk] || (bw_take && (lb_bw_chunk == lb_nw_chunk));
  wire nw_take = lb_nw_valid && (lb_nw_amo || !nw_bank_busy);

  assign lb_bw_gnt = bw_take;
  assign lb_nw_gnt = nw_take;

  // ---------------------------------------------------------------------------
  // Read registers
  // ---------------------------------------------------------------------------
  // Port A is presented one cycle ahead of its read. Port B keeps its timing
  // (data the cycle after the grant), so the tracker it presents is read
  // ahead whenever port A leaves the next cycle free, and a grant is given
  // only when the request is still the one that was read. The read ahead is
  // limited to a presented request and the cycle after a grant, when the next
  // one may already wait.
  reg              read_en_q;
  reg              read_b_q;
  reg  [TRK_W-1:0] read_trk_q;
  reg              rb_gnt_q;

  wire             rb_ahead = lb_rb_valid || rb_gnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_q  <= 1'b0;
      read_b_q   <= 1'b0;
      read_trk_q <= {TRK_W{1'b0}};
      rb_gnt_q   <= 1'b0;
    end else begin
      read_en_q <= lb_ra_valid || rb_ahead;
      read_b_q  <= !lb_ra_valid && rb_ahead;
      rb_gnt_q  <= lb_rb_gnt;
      if (lb_ra_valid || rb_ahead) begin
        read_trk_q <= lb_ra_valid ? lb_ra_trk : lb_rb_trk;
      end
    end
  end

  assign lb_rb_gnt = lb_rb_valid && read_b_q && (lb_rb_trk == read_trk_q);

  // ---------------------------------------------------------------------------
  // Chunk banks
  // ---------------------------------------------------------------------------
  // The RAM wrapper registers each write, which lands one cycle after its
  // grant, and merges it byte by byte into a read of that cycle.
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_bank
      reg               bank_we;
      reg [CHUNK_B-1:0] bank_be;
      reg [CHUNK_W-1:0] bank_wdata;
      reg [  TRK_W-1:0] bank_waddr;

      always @(*) begin
        bank_we    = 1'b0;
        bank_be    = {CHUNK_B{1'b0}};
        bank_wdata = lb_dpw_data[c*CHUNK_W+:CHUNK_W];
        bank_waddr = lb_dpw_trk;
        if (dpw_bank[c]) begin
          bank_we = 1'b1;
          bank_be = lb_dpw_be[c*CHUNK_B+:CHUNK_B];
        end else if (bw_take && (lb_bw_chunk == c)) begin
          bank_we    = 1'b1;
          bank_be    = lb_bw_be;
          bank_wdata = lb_bw_data;
          bank_waddr = lb_bw_trk;
        end else if (nw_take && !lb_nw_amo && (lb_nw_chunk == c)) begin
          bank_we    = 1'b1;
          bank_be    = lb_nw_be;
          bank_wdata = lb_nw_data;
          bank_waddr = lb_nw_trk;
        end
      end

      shn_ram_1r1w_lw #(
          .DEPTH  (NUM_TRACKERS),
          .WIDTH  (CHUNK_W),
          .WMASK_W(CHUNK_B)
      ) u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .re   (read_en_q),
          .raddr(read_trk_q),
          .rdata(lb_rdata[c*CHUNK_W+:CHUNK_W]),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .wmask(bank_be)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Atomic operand bank
  // ---------------------------------------------------------------------------
  // Atomic payloads are kept apart from the line so that a fill never has to
  // merge around the operand and compare words. The operand's poison is kept
  // with it, so it poisons only the atomic's own write.
  shn_ram_1r1w_lw #(
      .DEPTH  (NUM_TRACKERS),
      .WIDTH  (CHUNK_W + 4),
      .WMASK_W(1)
  ) u_amo_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_en_q),
      .raddr(read_trk_q),
      .rdata({lb_amo_rpois, lb_amo_rdata}),
      .we   (nw_take && lb_nw_amo),
      .waddr(lb_nw_trk),
      .wdata({lb_nw_poison, lb_nw_data}),
      .wmask(1'b1)
  );

endmodule
