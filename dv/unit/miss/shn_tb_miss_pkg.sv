// ============================================================================
// shn_tb_miss_pkg.sv : miss unit testbench helpers
// ============================================================================

package shn_tb_miss_pkg;

  // ---------------------------------------------------------------------------
  // Power-up memory contents
  // ---------------------------------------------------------------------------
  // Memory that has never been written reads as a hash of its beat address,
  // so every fill has checkable data without preloading.

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [255:0] init_beat(input longint beat_addr);
    logic [255:0] beat;
    for (int q = 0; q < 4; q++) begin
      beat[q*64+:64] = mix64({beat_addr[59:0], q[3:0]});
    end
    return beat;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] beat;
    for (int q = 0; q < 8; q++) beat[q*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

endpackage
