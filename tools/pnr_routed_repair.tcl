# Repairs of a routed unit, for the flow's hook after detailed routing
#
# The stock flow repairs timing last on global routes. Routing then adds skew
# to the clock tree, which the port clock of each corner takes in full, since
# it runs from the earliest register to the last. Here the routed tree is
# evened out against the worst slack, and timing is then repaired on the
# extracted wires, with the routes mended as each round goes.

if {[info exists ::env(RCX_RULES)]} {
  set rules $::env(RCX_RULES)
} else {
  set rules $::env(PLATFORM_DIR)/rcx_patterns.rules
}
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set extract_args [list -ext_model_file $rules]
set route_args [list -output_drc $drc_report]

repair_clock_tree -judge_by worst_slack -rounds 4 -more_rounds \
  -extract_args $extract_args -route_args $route_args
repair_routed_timing -setup_margin 20 -all_gains \
  -extract_args $extract_args -route_args $route_args

# Check the routes as they stand, since a round that was taken back leaves
# the report of its own routing behind
drt::check_drc -output_file $drc_report
