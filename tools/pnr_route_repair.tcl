# Timing repair on the routed design, before the fillers go in
#
# The flow's own repairs before routing see wires estimated from the
# placement or the global routes. On the whole instance at the layout size
# the estimate of the global routes put the worst slack at +23.5 ps, and the
# extracted wires of the finished route at -73.8 ps, on the exchange decode
# (from xch_i to the flow-control exchange's record registers), whose hold
# padding winds round packed rows. This step extracts the routed wires,
# repairs setup and hold on them, routes the changed nets again and keeps a
# round only if it gains.
#
# Runs as the flow's PRE_FILLCELL_TCL, in the fill step's own process, after
# the route step has written the routed design. The margins are those of the
# repairs before routing, which pnr/config.mk hands on to this step. The
# router's violation report of the repair goes to a file of its own; where
# the repair routes nothing, a check of the standing route writes it.

set repair_drc $::env(REPORTS_DIR)/5_route_repair_drc.rpt
file delete -force $repair_drc

set_propagated_clock [all_clocks]
set_dont_use $::env(DONT_USE_CELLS)

log_cmd repair_routed_timing \
  -setup_margin $::env(RDG_ROUTED_SETUP_MARGIN) \
  -hold_margin $::env(RDG_ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $repair_drc]

if { ![file exists $repair_drc] } {
  log_cmd detailed_route -check_only -output_drc $repair_drc
}
