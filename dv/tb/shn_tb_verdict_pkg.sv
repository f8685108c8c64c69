// ============================================================================
// shn_tb_verdict_pkg.sv : failed assertion count for test verdicts
// ============================================================================

package shn_tb_verdict_pkg;

  import "DPI-C" function int shn_tb_error_count();

  // A failed assertion calls $error. Past the first one a run goes on only
  // under +verilator+error+limit, and then the simulator's error count is
  // the only record of it, so every verdict reads the count here.
  function automatic int assert_failures();
    int count = shn_tb_error_count();
    if (count != 0) $display("ERROR: %0d failed assertions", count);
    return count;
  endfunction

endpackage
