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

  // Random initial contents
  // The rows are filled at time 1 from a stream named by the instance path,
  // after any fill of the wrapper's own at time 0, so the contents do not
  // depend on the order in which the RAMs start. Rows are read at the first
  // edge into the stream digest, which shows that nothing changed them.
  initial begin : fill
    if ($test$plusargs("shn_ram_random")) begin
      automatic rand_stream rng = new($sformatf("%m"));
      #1;
      for (int r = 0; r < DEPTH; r++) shn_ram_1rw.mem[r] = ram_rows#(WIDTH)::random_row(rng);
      @(posedge clk);
      for (int r = 0; r < DEPTH; r++) ram_rows#(WIDTH)::digest_row(rng, shn_ram_1rw.mem[r]);
    end
  end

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
                if (row[b+:32] === c.pattern) door_hit(id, r, b);
              end
            end
          end
          DOOR_FLIP: shn_ram_1rw.mem[c.row] = shn_ram_1rw.mem[c.row] ^ c.mask;
          DOOR_READ: door_value = shn_ram_1rw.mem[c.row][c.pos+:32];
          default:   fail($sformatf("RAM door %0d command %0d", id, c.kind));
        endcase
      end
    end
  end

endmodule

bind shn_ram_1rw shn_tb_ram_door #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_door (.clk(clk));

module shn_tb_tag_door #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input logic clk
);

  import shn_tb_pkg::*;

  int id = -1;

  // Only the tag RAMs of the tag pipeline take commands. The PLRU, sharer and
  // buffer RAMs share the wrapper and keep an idle door.
  initial begin
    automatic string path = $sformatf("%m");
    if (path_index(path, "g_tag") >= 0) begin
      id = tag_door_width.size();
      tag_door_register(path, WIDTH);
    end
  end

  always @(posedge clk) begin
    while (id >= 0 && tag_door_q[id].size() > 0) begin
      automatic tag_flip_t f = tag_door_q[id].pop_front();
      if (f.row < DEPTH && f.pos < WIDTH)
        shn_ram_1r1w.mem[f.row][f.pos] = ~shn_ram_1r1w.mem[f.row][f.pos];
      else fail($sformatf("tag RAM door %0d row %0d bit %0d out of range", id, f.row, f.pos));
    end
  end

endmodule

bind shn_ram_1r1w shn_tb_tag_door #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_tag_door (.clk(clk));
