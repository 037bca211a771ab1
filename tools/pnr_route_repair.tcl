# Timing repair on the routed design, before the fillers go in
#
# The flow's own repairs before routing see wires estimated from the
# placement or the global routes. On the whole instance at the layout size
# those estimates were up to 97 ps kinder than the extracted wires of the
# finished route on the exchange decode (from xch_i to the flow-control
# exchange's record registers), whose hold padding meanders round packed
# rows. This step extracts the routed wires, repairs setup and hold on them
# with the flow's margins, routes the changed nets again and keeps a round
# only if it gains. Its routing writes the router's violation report to a
# file of its own, which starts empty for a repair that routes nothing; the
# figures take the larger count of that file and the route step's.
#
# Runs as the flow's PRE_FILLCELL_TCL, in the fill step's own process, after
# the route step has written the routed design. The margins are those of the
# repairs before routing, which pnr/config.mk hands on to this step.

set repair_drc $::env(REPORTS_DIR)/5_route_repair_drc.rpt
close [open $repair_drc w]

set_propagated_clock [all_clocks]
set_dont_use $::env(DONT_USE_CELLS)

repair_routed_timing \
  -setup_margin $::env(RDG_ROUTED_SETUP_MARGIN) \
  -hold_margin $::env(RDG_ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $repair_drc]
