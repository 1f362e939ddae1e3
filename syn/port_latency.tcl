# =============================================================================
# port_latency.tcl
# Minimum input delay raised by the built clock tree's latency
# =============================================================================

# The units that drive a unit's inputs sit on the same clock tree, so once the
# tree is built their launching edge is taken no earlier than the unit's own
# earliest sink. Hold repair after the tree then buffers only what a neighbour
# on that tree would need. The 5% share matches constraint.sdc.
rename repair_timing_helper ew_repair_timing_helper

proc repair_timing_helper { args } {
  set earliest ""
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_min_rise]
    if {$arrival ne "" && ($earliest eq "" || $arrival < $earliest)} {
      set earliest $arrival
    }
  }
  if {$earliest eq ""} {
    error "port_latency.tcl: no clock arrival at any register"
  }

  set period [get_property [get_clocks core_clock] period]
  set io_min [expr {$period * 0.05 + $earliest}]
  puts "port_latency: earliest sink latency $earliest, minimum input delay $io_min"
  set_input_delay -min $io_min -clock core_clock [all_inputs -no_clocks]

  ew_repair_timing_helper {*}$args
}
