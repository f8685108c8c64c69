# ============================================================================
# sta.tcl : OpenSTA setup timing of a synthesized netlist, slow corner
# ============================================================================
# Run as: sta -exit sta.tcl, with STA_NETLIST (a list of netlist files),
# STA_TOP and STA_OUT set in the environment. STA_LIBS adds timing models
# of black-box blocks, and STA_MODEL names a timing model to write of the
# design.

set platform $::env(FLOW_HOME)/platforms/asap7
set out      $::env(STA_OUT)

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x256.lib
  fakeram7_256x32.lib
  fakeregfile_128x64.lib
  fakeregfile_64x64.lib
  fakeregfile_32x46.lib
} {
  read_liberty $platform/lib/NLDM/$lib
}
if {[info exists ::env(STA_LIBS)]} {
  foreach lib $::env(STA_LIBS) {
    read_liberty $lib
  }
}

foreach netlist $::env(STA_NETLIST) {
  read_verilog $netlist
}
link_design $::env(STA_TOP)
read_sdc [file join [file dirname [info script]] constraints.sdc]

# Reset fan-out is still unbuffered before placement, so recovery and removal
# on the asynchronous pins are left to the layout flow and only data pins
# are timed here.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set worst [sta::worst_slack -max]
set tns   [sta::total_negative_slack -max]

# Every failing endpoint is listed, or the 1,000 worst when none fails.
set path_ends [find_timing_paths -path_delay max -group_path_count 200000 \
                 -endpoint_path_count 1 -sort_by_slack -slack_max 0]
if {[llength $path_ends] < 1000} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1000 \
                   -endpoint_path_count 1 -sort_by_slack]
}
set fh [open $out/paths.txt w]
puts $fh [format "%-10s %-8s %-70s %s" slack stages startpoint endpoint]
foreach path_end $path_ends {
  set slack [sta::format_time [$path_end slack] 1]
  # The pins run from the endpoint back to the clock source. The launching
  # flop's clock pin names a register startpoint, and every cell output
  # pin is one stage.
  set pins [[$path_end path] pins]
  set start_pin [lindex $pins end]
  if {[get_full_name $start_pin] eq $clock_port && [llength $pins] > 1} {
    set start_pin [lindex $pins end-1]
  }
  set start [get_full_name $start_pin]
  set stages 0
  foreach pin $pins {
    if {[get_property $pin direction] eq "output" && [string first / [get_full_name $pin]] >= 0} {
      incr stages
    }
  }
  set end [get_full_name [$path_end pin]]
  puts $fh [format "%-10.1f %-8d %-70s %s" $slack $stages $start $end]
}
close $fh

set fh [open $out/summary.txt w]
puts $fh [format "worst_slack_ps %.1f" $worst]
puts $fh [format "tns_ps %.1f" $tns]
puts $fh "failing_endpoints [sta::endpoint_violation_count max]"
puts $fh "endpoints [sta::endpoint_count]"
close $fh

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/worst_paths.txt

# The slice is timed whole from its netlist. Eight copies of it would need
# eight times its memory, so the full build is timed against a model of
# the slice boundary written here.
if {[info exists ::env(STA_MODEL)] && $::env(STA_MODEL) ne ""} {
  write_timing_model -library_name $::env(STA_TOP) $::env(STA_MODEL)
}
