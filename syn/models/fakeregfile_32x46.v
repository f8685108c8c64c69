// ============================================================================
// fakeregfile_32x46.v : behavioral model of the ASAP7 fakeregfile_32x46 macro
// ============================================================================

module fakeregfile_32x46 (
    output reg  [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [45:0] wdata_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wmask_in,
    input  wire        wen_in,
    input  wire        wclk
);

  reg [45:0] mem[0:31];

  integer row;

  // Read port
  // A read of the row written on the same edge returns the old contents, and
  // the output is held while ren_in is low.
  always @(posedge rclk) begin
    if ((^ren_in === 1'bx) || (ren_in && (^raddr_in === 1'bx))) begin
      rdata_out <= {46{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Write port
  // Mask bits select the written bits. An unknown enable or address makes the
  // whole array unknown, because the written row cannot be named.
  always @(posedge wclk) begin
    if ((^wen_in === 1'bx) || (wen_in && (^waddr_in === 1'bx))) begin
      for (row = 0; row < 32; row = row + 1) begin
        mem[row] <= {46{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
