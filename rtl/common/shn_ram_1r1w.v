// ============================================================================
// shn_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module shn_ram_1r1w #(
    parameter DEPTH   = 64,
    parameter WIDTH   = 32,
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

  // each write-mask bit enables one lane of WIDTH / WMASK_W bits
  localparam LANE_W = WIDTH / WMASK_W;

  // ---------------------------------------------------------------------------
  // Storage array
  // ---------------------------------------------------------------------------
  // A read of the row being written in the same cycle returns the old
  // contents, and rdata holds its value while re is low.

  reg [WIDTH-1:0] mem[0:DEPTH-1];

`ifdef SHN_ASAP7
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  genvar lane;
  generate
    if (USE_MACRO) begin : g_macro
      wire [WIDTH-1:0] macro_rdata;

      shn_ram_1r1w_asap7 #(
          .DEPTH  (DEPTH),
          .WIDTH  (WIDTH),
          .WMASK_W(WMASK_W)
      ) u_tiler (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(macro_rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .wmask(wmask)
      );

      always @(*) begin
        rdata = macro_rdata;
      end
    end else begin : g_flop
      always @(posedge clk) begin
        if (re) begin
          rdata <= mem[raddr];
        end
      end

      for (lane = 0; lane < WMASK_W; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (we && wmask[lane]) begin
            mem[waddr][lane*LANE_W+:LANE_W] <= wdata[lane*LANE_W+:LANE_W];
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Random power-up contents
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin : init_random
    integer row;
    integer bit_pos;
    reg [31:0] random_word;
    if ($test$plusargs("shn_ram_random")) begin
      random_word = 32'd0;
      for (row = 0; row < DEPTH; row = row + 1) begin
        for (bit_pos = 0; bit_pos < WIDTH; bit_pos = bit_pos + 1) begin
          if (bit_pos % 32 == 0) begin
            random_word = $urandom;
          end
          mem[row][bit_pos] = random_word[bit_pos%32];
        end
      end
    end
  end
`endif

endmodule
