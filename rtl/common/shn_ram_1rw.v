// ============================================================================
// shn_ram_1rw.v : single-port RAM wrapper
// ============================================================================

module shn_ram_1rw #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output reg  [                            WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Storage array
  // ---------------------------------------------------------------------------
  // A write cycle also loads rdata with the old contents of the addressed row
  // (read-before-write), and rdata holds its value while en is low.

  reg [WIDTH-1:0] mem[0:DEPTH-1];

`ifdef SHN_ASAP7
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      wire [WIDTH-1:0] macro_rdata;

      shn_ram_1rw_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_tiler (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(macro_rdata)
      );

      always @(*) begin
        rdata = macro_rdata;
      end
    end else begin : g_flop
      always @(posedge clk) begin
        if (en) begin
          rdata <= mem[addr];
          if (we) begin
            mem[addr] <= wdata;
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
