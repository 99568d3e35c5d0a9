# ============================================================================
# grt_bc_hold.tcl : BC hold repair after global routing in the WC mode alone
# ============================================================================

# Global routing of the largest units in both corner modes grew past
# 12 GB, so they are routed and repaired in the WC mode alone. Hold is then
# repaired in a single BC scene, which takes the place of the WC scene for
# the rest of the step. That repair sees setup at BC only, which is why WC setup is
# reported again before and after it.
report_worst_slack -max

foreach library $::env(BC_LIB_FILES) {
  if { [lsearch -exact $::env(LIB_FILES) $library] < 0 } {
    read_liberty $library
  }
}
define_scene BC -liberty $::env(BC_LIB_FILES)
estimate_parasitics -global_routing
report_worst_slack -min

# Hold cells, routed incrementally
global_route -start_incremental
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
global_route -end_incremental

estimate_parasitics -global_routing
report_worst_slack -min
report_worst_slack -max
write_guides $::env(RESULTS_DIR)/route.guide
