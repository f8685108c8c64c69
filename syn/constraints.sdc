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
# each side gets a fifth of the period. The minimum input delay includes the
# peer's clock insertion delay (taken as 100 ps, like this block's), because
# an ideal-clock input would otherwise fail hold against the propagated
# clock of the capturing flop.
set input_delay_max    500
set input_delay_min    150
set output_delay_max   500
set output_delay_min   50

set data_inputs  [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
