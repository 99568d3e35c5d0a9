# ============================================================================
# route_hold.tcl : Hold repair on extracted wires after routing
# ============================================================================

# Extracted parasitics
global_connect
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef_file $::env(RESULTS_DIR)/5_2_route_hold.spef
write_spef $spef_file
read_spef $spef_file

# Hold cells. The route step clears HOLD_SLACK_MARGIN, so this repair aims
# at zero slack, on the same extracted wires that sign-off times.
global_route -start_incremental
repair_timing_helper -hold
detailed_placement
global_route -end_incremental

# New and moved nets, with the arguments of the step and its DRC report
detailed_route {*}$::all_args
