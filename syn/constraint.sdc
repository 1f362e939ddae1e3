# =============================================================================
# constraint.sdc
# One 333 MHz clock, port delays with separate minimum and maximum
# =============================================================================

set clk_period   3000
set io_max       [expr {$clk_period * 0.30}]
set io_hold      200

# Layout only: extra hold repair margin of the outputs (syn/config.mk)
set out_hold_margin [expr {[info exists ::env(OUT_HOLD_MARGIN)] ? $::env(OUT_HOLD_MARGIN) : 0}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks core_clock]

# Hold is checked on one edge, so cycle jitter drops out, and once the tree is
# built the propagated clock carries the skew. The 10 ps left stand for on-chip
# variation, which is not derated.
set_clock_uncertainty -hold  10 [get_clocks core_clock]

# Every port but the clock has both delays, the reset included. A port changes
# no earlier than io_hold after the edge at the unit's clock pin, counting the
# driving unit's own clock tree: each input may assume it and each output must
# hold that long, so the hold budgets of two neighbours meet. 200 ps is about a
# unit's clock tree latency at the slow corner, so a driver with a short tree
# pads its outputs and a receiver with a long tree pads its inputs.
set inputs       [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock core_clock $inputs
set_input_delay  -min $io_hold -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min [expr {-$io_hold - $out_hold_margin}] -clock core_clock [all_outputs]

# At the top the reset port reaches only the synchronizer's clear pins, whose
# release is synchronized. Below the top the port carries the synchronizer's
# output, so its release is timed by recovery and removal like any input.
set reset_ports  [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0 && $::env(DESIGN_NAME) eq "ew_top"} {
  set_false_path -from $reset_ports
}
