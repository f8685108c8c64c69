# ============================================================================
# input_reference.tcl : input delays counted from the latest clock sink
# ============================================================================

# ----------------------------------------------------------------------------
# Budget from constraints.sdc
# ----------------------------------------------------------------------------
proc shn_sdc_value {name} {
  set sdc [open $::env(SHN_SDC_FILE) r]
  set text [read $sdc]
  close $sdc
  if {![regexp -line "^set\\s+$name\\s+(\\S+)\\s*$" $text -> value]} {
    error "constraints.sdc sets no $name"
  }
  return $value
}

# ----------------------------------------------------------------------------
# Sink arrivals
# ----------------------------------------------------------------------------
# Returns the earliest and latest rising clock arrival at the register and
# macro clock pins at one corner, as {early_ps early_pin late_ps late_pin}.
proc shn_clock_arrivals {corner} {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set text [sta::redirect_string_end]

  set rise_block [lindex [regexp -inline {rise -> rise\n(.*?)\n\n} $text] 1]
  set sinks [regexp -all -inline -line {^\s*(-?[\d.]+)\s+network latency (\S+)$} $rise_block]
  set latency [regexp -inline -line {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $rise_block]
  if {[llength $sinks] != 6 || [llength $latency] != 3} {
    error "no clock latency report at corner $corner"
  }
  return [list [lindex $latency 1] [lindex $sinks 2] [lindex $latency 2] [lindex $sinks 5]]
}

# ----------------------------------------------------------------------------
# Input delays
# ----------------------------------------------------------------------------
# The delays are counted from the latest sink at the fast corner. The skew
# budget makes any sink a sound reference, and the latest one leaves the
# least hold pessimism.
proc shn_reference_inputs {} {
  set clock_port [shn_sdc_value clock_port]
  set skew       [shn_sdc_value clock_skew_budget]
  set delay_max  [expr {[shn_sdc_value input_delay_max] + $skew}]
  set delay_min  [expr {[shn_sdc_value clock_to_output_min] - $skew}]
  # A unit without registers keeps its input delays on the clock edge, as
  # constraints.sdc sets them, because no sink of its own can be a reference.
  if {[llength [all_registers -clock_pins]] == 0} {
    puts "Input delays -min $delay_min -max $delay_max stay on the clock edge: no clock sinks"
    return none
  }
  set reference  [lindex [shn_clock_arrivals BC] 3]

  set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
  set_input_delay -max $delay_max -clock core_clock -reference_pin [get_pins $reference] $data_inputs
  set_input_delay -min $delay_min -clock core_clock -reference_pin [get_pins $reference] $data_inputs
  puts "Input delays -min $delay_min -max $delay_max counted from $reference"
  return $reference
}

# ----------------------------------------------------------------------------
# Flow hook
# ----------------------------------------------------------------------------
# Sourced before clock tree synthesis and global routing. The flow has no hook
# between the new clock tree and its timing repair, so the repair helper is
# wrapped to re-issue the delays against the sinks as they now stand.
# Every registered input needs a few hold buffers under the skew budget, which
# in a small unit is past the resizer's default limit of 20 % of the cells.
# Under the 100 ps budget shn_llc_ingress needed more than 60 %, so the
# limit is 100 %, the most the resizer takes.
if {[info commands repair_timing_helper] ne "" && [info commands shn_flow_repair_timing] eq ""} {
  rename repair_timing_helper shn_flow_repair_timing
  proc repair_timing_helper {args} {
    shn_reference_inputs
    shn_flow_repair_timing {*}$args -max_buffer_percent 100
  }
}
