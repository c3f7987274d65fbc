# Flow hook after detailed route: laypnr repairs setup and hold once more on extracted
# parasitics, then checks the whole routed design again. The estimates of the earlier steps
# left port paths a few picoseconds short of hold at the fast corner (kv_mesh -10 ps).
# The route report is written anew, so that it counts the violations of the repaired layout.
# The flow drops HOLD_SLACK_MARGIN before this step, so impl.mk hands it on as ROUTED_HOLD_MARGIN.
repair_routed_timing -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
