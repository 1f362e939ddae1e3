# =============================================================================
# timing.tcl
# Setup and hold timing of a synthesized netlist per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# ABC leaves the reset net unbuffered and counts a model cell as one load, so
# the netlist is buffered here as placement would do, and recovery and removal
# are timed with the data pins
repair_design -pre_placement

set registers [all_registers]
set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg  -from $inputs    -to $registers
group_path -name reg2out -from $registers -to $outputs
group_path -name in2out  -from $inputs    -to $outputs

proc report_section {report title} {
  set handle [open $report a]
  puts $handle "== $title"
  close $handle
}

set report $::env(REPORTS_DIR)/ew_timing.rpt
set handle [open $report w]
puts $handle "== size"
puts $handle "cells [llength [get_cells -hierarchical *]]"
close $handle

# Ten worst endpoints per group, check and corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach group {reg2reg in2reg reg2out in2out core_clock} {
      report_section $report "$check $corner $group"
      report_checks -path_delay $delay -scenes $corner -path_group $group \
        -group_path_count 10 -endpoint_path_count 1 -format summary \
        -no_line_splits >> $report
    }
  }
}

# Worst setup path of each group at the slow corner, worst hold path overall
report_section $report "worst setup path per group"
report_checks -path_delay max -scenes $::env(CORNER) -format full -fields {fanout} \
  -digits 1 >> $report
report_section $report "worst hold path"
report_checks -path_delay min -format full -fields {fanout} -digits 1 >> $report

report_section $report "end"
