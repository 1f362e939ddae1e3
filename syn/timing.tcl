# =============================================================================
# timing.tcl
# Setup timing of a synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# Resets are not buffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# ABC buffers the fanout inside a netlist but counts a model cell as one load,
# so nets into model cells are buffered here, as placement would do
if {[env_var_exists_and_non_empty EW_MODEL_CELLS]} {
  repair_design -pre_placement
}

set registers [all_registers]
set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg  -from $inputs    -to $registers
group_path -name reg2out -from $registers -to $outputs
group_path -name in2out  -from $inputs    -to $outputs

set report $::env(REPORTS_DIR)/ew_timing.rpt
set handle [open $report w]
puts $handle "== size"
puts $handle "cells [llength [get_cells -hierarchical *]]"
close $handle

# Ten worst endpoints per group, then the worst path of each group
foreach group {reg2reg in2reg reg2out in2out core_clock} {
  set handle [open $report a]
  puts $handle "== group $group"
  close $handle
  report_checks -path_delay max -path_group $group -group_path_count 10 \
    -endpoint_path_count 1 -format summary -no_line_splits >> $report
}

set handle [open $report a]
puts $handle "== worst path per group"
close $handle
report_checks -path_delay max -format full -fields {fanout} -digits 1 >> $report

set handle [open $report a]
puts $handle "== end"
close $handle
