# ============================================================================
# constraints.sdc : 400 MHz clock and port delays, ASAP7 (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period   2500
set clock_port     clk

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The link, AXI and APB peers are assumed to register at their boundary, so
# each side gets a fifth of the period.
set input_delay_max       500
set clock_to_output_min   30
set clock_skew_budget     100
set output_delay_max      500
set output_delay_min      50

# Input delays are counted from one clock sink of the unit, not from the ideal
# edge, because in the slice every unit input is launched by a flop on the
# same tree. Every sink of the slice must arrive within clock_skew_budget of
# every other, so the launch lies within that budget of any sink and both
# delays are widened by it. input_reference.tcl moves the reference to the
# latest sink once the tree is built.
set data_inputs  [delete_from_list [all_inputs] [get_ports $clock_port]]
set clock_sinks  {}
foreach pin [all_registers -clock_pins] {
  lappend clock_sinks [list [get_full_name $pin] $pin]
}
set reference_option {}
if {[llength $clock_sinks] > 0} {
  set reference_pin [lindex [lsort -index 0 $clock_sinks] 0 1]
  set reference_option [list -reference_pin $reference_pin]
}

set_input_delay  -max [expr {$input_delay_max + $clock_skew_budget}] -clock core_clock \
  {*}$reference_option $data_inputs
set_input_delay  -min [expr {$clock_to_output_min - $clock_skew_budget}] -clock core_clock \
  {*}$reference_option $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
