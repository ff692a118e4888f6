# Hold, setup and slew repair on the extracted wires of the routed layout
# (POST_DETAIL_ROUTE_TCL), with laypnr's own incremental reroute

define_process_corner -ext_model_index 0 X

# The router's report is written again by each reroute, so report.py reads
# the violations of the repaired layout
repair_routed_timing \
  -rounds 3 \
  -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_args [list -max_buffer_percent 100] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1]
