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
  function automatic logic [WIDTH-1:0] random_row(rand_stream rng);
    logic [WIDTH+31:0] row = '0;
    for (int b = 0; b < WIDTH; b += 32) row[b +: 32] = rng.next();
    return row[WIDTH-1:0];
  endfunction

  initial begin : fill
    if ($test$plusargs("shn_ram_random")) begin
      automatic rand_stream rng = new($sformatf("%m"));
      #1;
      for (int r = 0; r < DEPTH; r++) shn_ram_1r1w.mem[r] = random_row(rng);
      @(posedge clk);
      for (int r = 0; r < DEPTH; r++) begin
        automatic logic [WIDTH+31:0] row = {32'd0, shn_ram_1r1w.mem[r]};
        for (int b = 0; b < WIDTH; b += 32) rng.digest = mix64(rng.digest ^ 64'(row[b +: 32]));
      end
    end
  end

endmodule

bind shn_ram_1r1w shn_tb_ram_fill #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
) u_tb_fill (
    .clk (clk)
);
