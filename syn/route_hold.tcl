# =============================================================================
# route_hold.tcl
# Hold repair on the extracted parasitics of the detailed route, sourced by
# the flow after detailed routing (POST_DETAIL_ROUTE_TCL)
# =============================================================================

# The margin of the repair after global routing does not survive detailed
# routing on every path, because the routed clock tree and wires differ from
# the global route's estimate. This step times the routed layout on the same
# extraction that the sign-off report uses, repairs hold to a small margin,
# then places and routes the inserted buffers incrementally.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

set ew_margin $::env(ROUTE_HOLD_MARGIN)
if { [sta::worst_slack -min] < $ew_margin } {
  log_cmd repair_timing -hold -hold_margin $ew_margin -verbose
  log_cmd global_route -start_incremental
  log_cmd detailed_placement
  log_cmd global_route -end_incremental
  log_cmd detailed_route {*}$all_args
} else {
  puts "route hold: worst hold slack [sta::format_time [sta::worst_slack -min] 1] ps, no repair"
}
