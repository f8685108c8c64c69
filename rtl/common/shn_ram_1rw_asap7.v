// ============================================================================
// shn_ram_1rw_asap7.v : single-port RAM tiled from ASAP7 fakeram7 macros
// ============================================================================

module shn_ram_1rw_asap7 #(
    parameter DEPTH = 4096,
    parameter WIDTH = 288
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output reg  [                            WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  // Columns of fakeram7_256x256 carry the width in 256-bit steps and
  // fakeram7_256x32 columns carry the rest, so a 288-bit bank row wastes no
  // bit. Rows are tiled 256 deep.

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam WIDE_W = 256;
  localparam NARROW_W = 32;
  localparam ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam WIDE_COLS = WIDTH / WIDE_W;
  localparam NARROW_COLS = (WIDTH - WIDE_COLS * WIDE_W + NARROW_W - 1) / NARROW_W;
  localparam PAD_W = WIDE_COLS * WIDE_W + NARROW_COLS * NARROW_W;

  // ---------------------------------------------------------------------------
  // Address and data split
  // ---------------------------------------------------------------------------
  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [      TILE_W-1:0] tile_sel;
  wire [       PAD_W-1:0] wdata_pad;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MACRO_ADDR_W; bit_index = bit_index + 1) begin : g_addr
      if (bit_index < ADDR_W) begin : g_used
        assign macro_addr[bit_index] = addr[bit_index];
      end else begin : g_pad
        assign macro_addr[bit_index] = 1'b0;
      end
    end

    if (ROW_TILES > 1) begin : g_tile_sel
      assign tile_sel = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_tile
      assign tile_sel = 1'b0;
    end

    for (bit_index = 0; bit_index < PAD_W; bit_index = bit_index + 1) begin : g_wdata
      if (bit_index < WIDTH) begin : g_used
        assign wdata_pad[bit_index] = wdata[bit_index];
      end else begin : g_pad
        assign wdata_pad[bit_index] = 1'b0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  // Read bits of the padding columns above WIDTH are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_TILES*PAD_W-1:0] tile_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_TILES*WIDTH-1:0] tile_pick;
  reg  [         TILE_W-1:0] tile_sel_q;

  genvar tile;
  genvar column;
  generate
    for (tile = 0; tile < ROW_TILES; tile = tile + 1) begin : g_tile
      localparam [TILE_W-1:0] TILE_INDEX = tile;

      wire tile_ce = en && (tile_sel == TILE_INDEX);

      assign tile_pick[tile*WIDTH+:WIDTH] = {WIDTH{tile_sel_q == TILE_INDEX}} &
          tile_rdata[tile*PAD_W+:WIDTH];

      for (column = 0; column < WIDE_COLS; column = column + 1) begin : g_wide
        fakeram7_256x256 u_macro (
            .rd_out (tile_rdata[tile*PAD_W+column*WIDE_W+:WIDE_W]),
            .addr_in(macro_addr),
            .we_in  (we),
            .wd_in  (wdata_pad[column*WIDE_W+:WIDE_W]),
            .clk    (clk),
            .ce_in  (tile_ce)
        );
      end

      for (column = 0; column < NARROW_COLS; column = column + 1) begin : g_narrow
        fakeram7_256x32 u_macro (
            .rd_out (tile_rdata[tile*PAD_W+WIDE_COLS*WIDE_W+column*NARROW_W+:NARROW_W]),
            .addr_in(macro_addr),
            .we_in  (we),
            .wd_in  (wdata_pad[WIDE_COLS*WIDE_W+column*NARROW_W+:NARROW_W]),
            .clk    (clk),
            .ce_in  (tile_ce)
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  // The select follows the last enabled access, and a macro keeps its output
  // while ce_in is low, so rdata holds between accesses as in the flop model.

  always @(posedge clk) begin
    if (en) begin
      tile_sel_q <= tile_sel;
    end
  end

  integer tile_index;

  always @(*) begin
    rdata = {WIDTH{1'b0}};
    for (tile_index = 0; tile_index < ROW_TILES; tile_index = tile_index + 1) begin
      rdata = rdata | tile_pick[tile_index*WIDTH+:WIDTH];
    end
  end

endmodule
