// ============================================================================
// shn_tb_miss_pkg.sv : miss unit testbench helpers
// ============================================================================

package shn_tb_miss_pkg;

  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

endpackage
