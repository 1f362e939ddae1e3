# =============================================================================
# constraint.sdc
# One 333 MHz clock, port delays with separate minimum and maximum
# =============================================================================

set clk_period   3000
set io_max       [expr {$clk_period * 0.30}]
set io_min       [expr {$clk_period * 0.05}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks core_clock]

# Hold is checked on one edge, so cycle jitter drops out, and once the tree is
# built the propagated clock carries the skew. The 10 ps left stand for on-chip
# variation, which is not derated.
set_clock_uncertainty -hold  10 [get_clocks core_clock]

# Every port but the clock has both delays, the reset included
set inputs       [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock core_clock $inputs
set_input_delay  -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is released through the synchronizer, so its input is not timed
# against the clock. Datapath cells synthesized alone have no reset port.
set reset_ports  [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
