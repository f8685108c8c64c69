// ============================================================================
// shn_tb_tests_walk.svh : register reads held through the tag walk
// ============================================================================

// ---------------------------------------------------------------------------
// test_status_held_read
// ---------------------------------------------------------------------------
// After each block reset a read of STATUS starts one cycle later than the
// last, from the cycle in which rst_n rises until past the end of the tag
// walk, and holds PSEL and PENABLE until PREADY. Every read must return init
// done set and maintenance idle.
task automatic test_status_held_read();
  int last = NUM_SETS + 12;
  int held = 0, last_held = -1;
  logic [31:0] status;
  int unsigned waits;

  for (int d = 0; d <= last; d++) begin
    rst_n = 0;
    u_net.observe = 0;
    cycles(2);
    forget_state();
    cycles(6);
    @(negedge clk);
    rst_n = 1;
    u_net.observe = 1;
    u_apb.read_at(d, REG_STATUS, status, waits);
    checks++;
    if (status != 32'h0000_0001)
      fail($sformatf(
           "STATUS read started %0d cycles after reset reads %08h after %0d wait cycles, expected 00000001",
           d,
           status,
           waits
           ));
    if (waits > 0) begin
      held++;
      last_held = d;
    end
    wait_links();
    cycles(20);
  end

  // the sweep must reach into the walk
  $display("  %0d of %0d reads held by the walk, the last started %0d cycles after reset", held,
           last + 1, last_held);
  checks++;
  if (held == 0) fail("no STATUS read was held by the tag walk");
  checks++;
  if (last_held >= last) fail($sformatf("reads are still held %0d cycles after reset", last));
endtask

`SHN_TB_TEST("test_status_held_read", test_status_held_read)
