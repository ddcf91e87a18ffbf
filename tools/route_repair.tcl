# Timing repair on the routed layout

# Repair setup and hold on extracted wires after detailed routing. The stock
# flow repairs hold last on global-route estimates, and the fast corner then
# lost up to 30 ps on the routed wires. The 5 ps margin is kept for the fill
# cells that go in afterwards. Routing again rewrites the router's violation
# report, which the sign-off reads.
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
