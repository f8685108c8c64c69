// ============================================================================
// shn_tb_ram_fill.sv : initial rows of two-port RAMs
// ============================================================================

module shn_tb_ram_fill #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input logic clk
);

  import shn_tb_pkg::*;

  // Filled at time 1 from a stream named by the instance path, as in
  // shn_tb_ram_door, so the contents do not depend on process order.
  initial begin : fill
    if ($test$plusargs("shn_ram_random")) begin
      automatic rand_stream rng = new($sformatf("%m"));
      #1;
      for (int r = 0; r < DEPTH; r++) shn_ram_1r1w.mem[r] = ram_rows#(WIDTH)::random_row(rng);
      @(posedge clk);
      for (int r = 0; r < DEPTH; r++) ram_rows#(WIDTH)::digest_row(rng, shn_ram_1r1w.mem[r]);
    end
  end

endmodule

bind shn_ram_1r1w shn_tb_ram_fill #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_fill (.clk(clk));
