// ============================================================================
// fakeram7_256x256.v : behavioral model of the ASAP7 fakeram7_256x256 macro
// ============================================================================

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:255];

  integer row;

  // Read-before-write on an enabled cycle, output held while disabled. An
  // unknown enable, write enable or address gives unknown read data, and the
  // whole array becomes unknown when a write cannot be ruled out.
  always @(posedge clk) begin
    if ((^ce_in === 1'bx) || (ce_in && (^{we_in, addr_in} === 1'bx))) begin
      rd_out <= {256{1'bx}};
      if (we_in !== 1'b0) begin
        for (row = 0; row < 256; row = row + 1) begin
          mem[row] <= {256{1'bx}};
        end
      end
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule
