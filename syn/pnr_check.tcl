# ============================================================================
# pnr_check.tcl : routed-slice sign-off checks at both corners
# ============================================================================
# Run through the flow's run target, so the flow's environment is set.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set fh [open $::env(REPORTS_DIR)/signoff.txt w]

# ----------------------------------------------------------------------------
# Clock sinks and input reference
# ----------------------------------------------------------------------------
# The input delays hold only while the unit's own sinks stay within the skew
# budget at both corners, so the spread is reported for report.py to compare.
source [file join [file dirname [info script]] input_reference.tcl]
set reference [shn_reference_inputs]
puts $fh "clock_skew_budget [shn_sdc_value clock_skew_budget]"
puts $fh "input_reference $reference"
puts $fh "input_delay_min [expr {[shn_sdc_value clock_to_output_min] - [shn_sdc_value clock_skew_budget]}]"
puts $fh "input_delay_max [expr {[shn_sdc_value input_delay_max] + [shn_sdc_value clock_skew_budget]}]"
set sink_count [llength [all_registers -clock_pins]]
puts $fh "clock_sinks $sink_count"
foreach corner [expr {$sink_count > 0 ? $::env(CORNERS) : {}}] {
  lassign [shn_clock_arrivals $corner] early early_pin late late_pin
  puts $fh "clock_early_$corner $early"
  puts $fh "clock_early_pin_$corner $early_pin"
  puts $fh "clock_late_$corner $late"
  puts $fh "clock_late_pin_$corner $late_pin"
  puts $fh "clock_spread_$corner [format %.1f [expr {$late - $early}]]"
}

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $fh "setup_ws_$corner [sta::worst_slack -max -corner $corner]"
  puts $fh "setup_tns_$corner [sta::total_negative_slack -max -corner $corner]"
  puts $fh "hold_ws_$corner [sta::worst_slack -min -corner $corner]"
  puts $fh "hold_tns_$corner [sta::total_negative_slack -min -corner $corner]"
}

# ----------------------------------------------------------------------------
# Reset recovery and removal
# ----------------------------------------------------------------------------
# rst_n reaches the reset pins of every unit without a synchronizer. The slack
# above holds these checks too, and they are also reported on their own, so a
# unit whose reset pins went untimed cannot pass.
foreach corner $::env(CORNERS) {
  foreach {delay role} {max recovery min removal} {
    set path_ends [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner \
                     -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    puts $fh "${role}_checks_$corner [llength $path_ends]"
    if {[llength $path_ends] > 0} {
      set worst [lindex $path_ends 0]
      puts $fh "${role}_ws_$corner [sta::format_time [$worst slack] 1]"
      puts $fh "${role}_pin_$corner [get_full_name [$worst pin]]"
    }
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more terminals and no wire is counted unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $fh "unrouted_nets $unrouted"

# The router's final violation count is taken from its metrics, and a
# missing count is reported as -1 so that it can never read as clean.
set violations -1
set metrics_file $::env(LOG_DIR)/5_2_route.json
if {[file exists $metrics_file]} {
  set metrics [open $metrics_file r]
  regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $metrics] -> violations
  close $metrics
}
puts $fh "drc_violations $violations"

# ----------------------------------------------------------------------------
# Instances
# ----------------------------------------------------------------------------
# Tap, filler and decap cells are physical only and are not counted.
set std_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr std_cells
  }
}
puts $fh "std_cells $std_cells"
puts $fh "macros $macros"
close $fh
