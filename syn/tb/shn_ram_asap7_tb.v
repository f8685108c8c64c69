// ============================================================================
// shn_ram_asap7_tb.v : macro tilers against a flop reference, random
// ============================================================================

`timescale 1ns / 1ps

module shn_ram_asap7_tb;

  parameter DEPTH = 512;
  parameter WIDTH = 288;
  parameter WMASK_W = 1;
  parameter TWO_PORT = 0;
  parameter CYCLES = 20000;
  parameter SEED = 1;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LANE_W = WIDTH / WMASK_W;

  reg                   clk;
  reg                   read_en;
  reg                   write_en;
  reg     [ ADDR_W-1:0] read_addr;
  reg     [ ADDR_W-1:0] write_addr;
  reg     [  WIDTH-1:0] write_data;
  reg     [WMASK_W-1:0] write_mask;
  wire    [  WIDTH-1:0] dut_rdata;

  reg     [  WIDTH-1:0] ref_mem    [0:DEPTH-1];
  reg     [  WIDTH-1:0] ref_rdata;
  reg     [  WIDTH-1:0] old_row;
  reg                   checking;

  integer               seed;
  integer               cycle;
  integer               lane;
  integer               word;
  integer               errors;
  integer               reads;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  generate
    if (TWO_PORT) begin : g_1r1w
      shn_ram_1r1w_asap7 #(
          .DEPTH  (DEPTH),
          .WIDTH  (WIDTH),
          .WMASK_W(WMASK_W)
      ) u_dut (
          .clk  (clk),
          .re   (read_en),
          .raddr(read_addr),
          .rdata(dut_rdata),
          .we   (write_en),
          .waddr(write_addr),
          .wdata(write_data),
          .wmask(write_mask)
      );
    end else begin : g_1rw
      shn_ram_1rw_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_dut (
          .clk  (clk),
          .en   (read_en || write_en),
          .we   (write_en),
          .addr (write_en ? write_addr : read_addr),
          .wdata(write_data),
          .rdata(dut_rdata)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stimulus and reference
  // ---------------------------------------------------------------------------
  // Addresses are drawn from a few rows at each end of every macro tile so
  // that reads often meet rows written earlier.

  function [ADDR_W-1:0] pick_addr;
    input integer draw;
    reg [31:0] raw;
    begin
      raw = draw;
      if (raw[3]) begin
        pick_addr = raw[31:4] % DEPTH;
      end else begin
        pick_addr = ((raw[31:8] % ((DEPTH + 63) / 64)) * 64 + raw[2:0] + (raw[4] ? 56 : 0)) % DEPTH;
      end
    end
  endfunction

  always #1 clk = !clk;

  initial begin
    clk = 1'b0;
    seed = SEED;
    errors = 0;
    reads = 0;
    checking = 1'b0;
    read_en = 1'b0;
    write_en = 1'b0;
    read_addr = {ADDR_W{1'b0}};
    write_addr = {ADDR_W{1'b0}};
    write_data = {WIDTH{1'b0}};
    write_mask = {WMASK_W{1'b1}};

    // fill every row so the comparison never meets unknown contents
    for (cycle = 0; cycle < DEPTH; cycle = cycle + 1) begin
      @(negedge clk);
      write_en   = 1'b1;
      read_en    = 1'b0;
      write_addr = cycle;
      write_mask = {WMASK_W{1'b1}};
      for (word = 0; word < WIDTH; word = word + 32) begin
        write_data = {write_data[WIDTH-1:0], $random(seed)};
      end
      ref_mem[cycle] = write_data;
    end

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (checking && (dut_rdata !== ref_rdata)) begin
        errors = errors + 1;
        if (errors < 10) begin
          $display("mismatch at cycle %0d: got %h expected %h", cycle, dut_rdata, ref_rdata);
        end
      end

      read_en  = ($random(seed) & 3) != 0;
      write_en = ($random(seed) & 3) == 0;
      if (!TWO_PORT && write_en) begin
        read_en = 1'b0;
      end
      read_addr  = pick_addr($random(seed));
      write_addr = TWO_PORT && (($random(seed) & 3) == 0) ? read_addr : pick_addr($random(seed));
      for (word = 0; word < WIDTH; word = word + 32) begin
        write_data = {write_data[WIDTH-1:0], $random(seed)};
      end
      write_mask = TWO_PORT ? $random(seed) : {WMASK_W{1'b1}};

      // reference: read-before-write, output held while idle
      if (TWO_PORT) begin
        if (read_en) begin
          ref_rdata = ref_mem[read_addr];
          checking  = 1'b1;
          reads     = reads + 1;
        end
      end else if (read_en || write_en) begin
        ref_rdata = ref_mem[write_en?write_addr : read_addr];
        checking  = 1'b1;
        reads     = reads + 1;
      end
      if (write_en) begin
        old_row = ref_mem[write_addr];
        for (lane = 0; lane < WMASK_W; lane = lane + 1) begin
          if (write_mask[lane]) begin
            old_row[lane*LANE_W+:LANE_W] = write_data[lane*LANE_W+:LANE_W];
          end
        end
        ref_mem[write_addr] = old_row;
      end
    end

    if (errors == 0 && reads > 0) begin
      $display("PASS %0dx%0d mask %0d two-port %0d: %0d reads", DEPTH, WIDTH, WMASK_W, TWO_PORT,
               reads);
    end else begin
      $display("FAIL %0dx%0d mask %0d two-port %0d: %0d mismatches", DEPTH, WIDTH, WMASK_W,
               TWO_PORT, errors);
    end
    $finish;
  end

endmodule
