# =============================================================================
# constraint.sdc
# One 333 MHz clock, port delays with separate minimum and maximum
# =============================================================================

set clk_period   3000
set io_max       [expr {$clk_period * 0.30}]
set io_min       [expr {$clk_period * 0.05}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -max $io_max -clock core_clock $data_inputs
set_input_delay  -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is released through the synchronizer, so its input is not timed
# against the clock
set_false_path -from [get_ports rst_ni]
