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
set input_delay_max    500
set input_delay_min    30
set output_delay_max   500
set output_delay_min   50

set data_inputs  [delete_from_list [all_inputs] [get_ports $clock_port]]

# In the slice every unit input is launched by a register on the same clock
# tree, and several reach macro write pins (50 ps hold) through a mux only.
# Input delays are therefore counted from the clock arrival at one of the
# unit's own clock sinks, not from the ideal edge, and the minimum is the
# fast-corner clock-to-output of the smallest flop (34 ps), rounded down.
# Counted from the ideal edge, every such pin would fail hold by the whole
# insertion delay, which no launch in the slice can produce.
set clock_sinks {}
foreach pin [all_registers -clock_pins] {
  lappend clock_sinks [list [get_full_name $pin] $pin]
}
set reference_option {}
if {[llength $clock_sinks] > 0} {
  set reference_pin [lindex [lsort -index 0 $clock_sinks] 0 1]
  set reference_option [list -reference_pin $reference_pin]
}

set_input_delay  -max $input_delay_max  -clock core_clock {*}$reference_option $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock {*}$reference_option $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
