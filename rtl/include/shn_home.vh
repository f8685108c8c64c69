// ============================================================================
// shn_home.vh : home function, line address to slice
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body that has NUM_SLICES in scope. The 4-bit XOR
// fold of the line address is reduced modulo NUM_SLICES through a constant
// table, so no divider is built.

function automatic [63:0] shn_home_table;
  input integer slices;
  integer f;
  reg [3:0] slice;
  begin
    shn_home_table = 64'd0;
    slice = 4'd0;
    for (f = 0; f < 16; f = f + 1) begin
      shn_home_table[f*4 +: 4] = slice;
      slice = ({28'd0, slice} == slices - 1) ? 4'd0 : slice + 4'd1;
    end
  end
endfunction

localparam [63:0] HOME_TABLE = shn_home_table(NUM_SLICES);

function automatic [3:0] shn_home_fold;
  input [47:0] laddr;
  integer i;
  begin
    shn_home_fold = 4'd0;
    for (i = 0; i < 12; i = i + 1) begin
      shn_home_fold = shn_home_fold ^ laddr[i*4 +: 4];
    end
  end
endfunction

// line address as carried in MSG_LADDR_W bits
function automatic [3:0] shn_home_slice;
  input [45:0] laddr;
  reg [3:0] fold;
  begin
    fold = shn_home_fold({2'b00, laddr});
    shn_home_slice = HOME_TABLE[fold*4 +: 4];
  end
endfunction
/* verilator lint_on UNUSEDPARAM */
