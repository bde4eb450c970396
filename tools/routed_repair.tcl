# =============================================================================
# routed_repair.tcl : repair of timing on the extracted routed layout
# =============================================================================

# The flow repairs setup and hold on estimated wires only. On the extracted
# wires of one routed layout reset paths missed setup at WC by up to 117 ps
# and hold ends were left up to 6.2 ps short. repair_routed_timing repairs
# both on the extraction, routes the changed nets again and keeps a round
# only if it gains.
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)]

# The router's DRC report is written again from the final wires, because
# the pass check reads it.
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
