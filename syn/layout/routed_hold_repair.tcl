# Hold repair on the extracted wires of the routed design (the flow's POST_DETAIL_ROUTE_TCL)

# Extracted parasitics
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
write_spef $spef
read_spef $spef
file delete $spef

# Repair, then route the nets it touched
set hold_margin $::env(WME_ROUTED_HOLD_MARGIN)
if {[worst_slack -min] < $hold_margin} {
  global_route -start_incremental
  repair_timing -hold -hold_margin $hold_margin \
    -setup_margin $::env(WME_ROUTED_HOLD_SETUP_MARGIN)
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
}
