// ============================================================================
// shn_tb_waivers.vlt : lint waivers for testbench files
// ============================================================================
`verilator_config

// flits are carried at the widest class width and sliced per class
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tests/*"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"
// testbench loops and queues are evaluated every cycle on purpose
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule BLKSEQ -file "*dv/tests/*"
// knobs and statistics are read only by some tests
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*"
// testbench files hold helper types and several modules
lint_off -rule DECLFILENAME -file "*dv/tb/*"
// a delay computed from a plusarg
lint_off -rule ZERODLY -file "*dv/tests/*"
// testbench state starts from its declared value and processes update it
lint_off -rule PROCASSINIT -file "*dv/tb/*"
lint_off -rule PROCASSINIT -file "*dv/tests/*"
// the testbench reset is stimulus, taken asynchronously by the models and sampled by the monitors
lint_off -rule SYNCASYNCNET -file "*dv/tb/*"
// the monitors sample the top-level reset on the clock, which the reset synchronizer takes asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/common/shn_rst_sync.v"
// checkers of proved properties take a unit's whole port group and use part of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/*_formal_chk.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sva/*_formal_chk.sv"
