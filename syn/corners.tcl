# =============================================================================
# corners.tcl
# Worst setup and hold slack of a routed layout per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The layout's SDC carries the outputs' repair margin, so the constraint is
# read again without it
set ::env(OUT_HOLD_MARGIN) 0
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/ew_corners.rpt
set handle [open $report w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold  [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts $handle "corner $corner setup $setup hold $hold"
}
puts $handle "end"
close $handle
