// ============================================================================
// shn_tb_ram_door.sv : backdoor into the data-bank RAM rows
// ============================================================================

module shn_tb_ram_door #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input logic clk
);

  import shn_tb_pkg::*;

  // Only rows of the data width belong to data banks, and every other RAM of
  // the slice gets an empty door.
  if (WIDTH == DOOR_ROW_W) begin : g_door
    int id = -1;

    initial id = door_register($sformatf("%m"), DEPTH);

    always @(posedge clk) begin
      while (id >= 0 && door_q[id].size() > 0) begin
        automatic door_cmd_t c = door_q[id].pop_front();
        case (c.kind)
          DOOR_FIND: begin
            // Keep the row scan a loop. Unrolled, it is copied into every
            // data RAM of every slice, 23 MB of C++ in the 16-slice build.
            /*verilator unroll_disable*/
            for (int r = 0; r < DEPTH; r++) begin
              automatic logic [WIDTH-1:0] row = shn_ram_1rw.mem[r];
              for (int b = 0; b + 32 <= WIDTH; b++) begin
                if (row[b +: 32] === c.pattern) door_hit(id, r, b);
              end
            end
          end
          DOOR_FLIP: shn_ram_1rw.mem[c.row] = shn_ram_1rw.mem[c.row] ^ c.mask;
          default: fail($sformatf("RAM door %0d command %0d", id, c.kind));
        endcase
      end
    end
  end

endmodule

bind shn_ram_1rw shn_tb_ram_door #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
) u_tb_door (
    .clk (clk)
);
