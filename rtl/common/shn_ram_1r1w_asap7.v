// ============================================================================
// shn_ram_1r1w_asap7.v : one-read one-write RAM tiled from fakeregfile macros
// ============================================================================

module shn_ram_1r1w_asap7 #(
    parameter DEPTH   = 512,
    parameter WIDTH   = 864,
    parameter WMASK_W = 1
) (
    input  wire                                         clk,
    input  wire                                         re,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr,
    output reg  [                            WIDTH-1:0] rdata,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr,
    input  wire [                            WIDTH-1:0] wdata,
    input  wire [                          WMASK_W-1:0] wmask
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  // The shallowest fakeregfile that holds DEPTH in one row of tiles is used,
  // and fakeregfile_128x64 above 64 rows, because it has the least area per
  // bit. Its bit write mask carries the lane mask.

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam SHAPE_32X46 = 0;
  localparam SHAPE_64X64 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE = (DEPTH > 64) ? SHAPE_128X64 : (DEPTH > 32) ? SHAPE_64X64 : SHAPE_32X46;
  localparam MACRO_DEPTH = (SHAPE == SHAPE_128X64) ? 128 : (SHAPE == SHAPE_64X64) ? 64 : 32;
  localparam MACRO_ADDR_W = (SHAPE == SHAPE_128X64) ? 7 : (SHAPE == SHAPE_64X64) ? 6 : 5;
  localparam MACRO_W = (SHAPE == SHAPE_32X46) ? 46 : 64;
  localparam ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = COLUMNS * MACRO_W;
  localparam LANE_W = WIDTH / WMASK_W;

  // ---------------------------------------------------------------------------
  // Address, data and mask split
  // ---------------------------------------------------------------------------
  wire [MACRO_ADDR_W-1:0] macro_raddr;
  wire [MACRO_ADDR_W-1:0] macro_waddr;
  wire [      TILE_W-1:0] read_tile;
  wire [      TILE_W-1:0] write_tile;
  wire [       PAD_W-1:0] wdata_pad;
  wire [       PAD_W-1:0] bit_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MACRO_ADDR_W; bit_index = bit_index + 1) begin : g_addr
      if (bit_index < ADDR_W) begin : g_used
        assign macro_raddr[bit_index] = raddr[bit_index];
        assign macro_waddr[bit_index] = waddr[bit_index];
      end else begin : g_pad
        assign macro_raddr[bit_index] = 1'b0;
        assign macro_waddr[bit_index] = 1'b0;
      end
    end

    if (ROW_TILES > 1) begin : g_tile_sel
      assign read_tile  = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_tile = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_tile
      assign read_tile  = 1'b0;
      assign write_tile = 1'b0;
    end

    for (bit_index = 0; bit_index < PAD_W; bit_index = bit_index + 1) begin : g_wdata
      if (bit_index < WIDTH) begin : g_used
        assign wdata_pad[bit_index] = wdata[bit_index];
        assign bit_mask[bit_index]  = wmask[bit_index/LANE_W];
      end else begin : g_pad
        assign wdata_pad[bit_index] = 1'b0;
        assign bit_mask[bit_index]  = 1'b0;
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
  reg  [         TILE_W-1:0] read_tile_q;

  genvar tile;
  genvar column;
  generate
    for (tile = 0; tile < ROW_TILES; tile = tile + 1) begin : g_tile
      localparam [TILE_W-1:0] TILE_INDEX = tile;

      wire tile_re = re && (read_tile == TILE_INDEX);
      wire tile_we = we && (write_tile == TILE_INDEX);

      assign tile_pick[tile*WIDTH+:WIDTH] = {WIDTH{read_tile_q == TILE_INDEX}} &
          tile_rdata[tile*PAD_W+:WIDTH];

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(tile_rdata[tile*PAD_W+column*MACRO_W+:MACRO_W]),
              .raddr_in (macro_raddr),
              .ren_in   (tile_re),
              .rclk     (clk),
              .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
              .waddr_in (macro_waddr),
              .wmask_in (bit_mask[column*MACRO_W+:MACRO_W]),
              .wen_in   (tile_we),
              .wclk     (clk)
          );
        end else if (SHAPE == SHAPE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(tile_rdata[tile*PAD_W+column*MACRO_W+:MACRO_W]),
              .raddr_in (macro_raddr),
              .ren_in   (tile_re),
              .rclk     (clk),
              .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
              .waddr_in (macro_waddr),
              .wmask_in (bit_mask[column*MACRO_W+:MACRO_W]),
              .wen_in   (tile_we),
              .wclk     (clk)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(tile_rdata[tile*PAD_W+column*MACRO_W+:MACRO_W]),
              .raddr_in (macro_raddr),
              .ren_in   (tile_re),
              .rclk     (clk),
              .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
              .waddr_in (macro_waddr),
              .wmask_in (bit_mask[column*MACRO_W+:MACRO_W]),
              .wen_in   (tile_we),
              .wclk     (clk)
          );
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  // The select follows the last enabled read, and a macro keeps its output
  // while ren_in is low, so rdata holds between reads as in the flop model.

  always @(posedge clk) begin
    if (re) begin
      read_tile_q <= read_tile;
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
