# The soft buffer's repair after global routing. The flow's own repair (left out by
# SKIP_INCREMENTAL_REPAIR) buffers the nets that run into and over the slices for slew and length,
# and at the full size its buffers overfilled the routing. Here only timing is repaired, on the
# parasitics of the global routes, and the moved cells are routed again.
estimate_parasitics -global_routing
repair_timing -setup_margin 20 -hold_margin 0 -repair_tns 100 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
