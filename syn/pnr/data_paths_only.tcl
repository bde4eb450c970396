# =============================================================================
# data_paths_only.tcl : leave the reset input out of timing
# =============================================================================

# Paths from the reset input are false only until repair_design has buffered
# its net, so all_paths.tcl removes this exception before any SDC is written.
set_false_path -from [get_ports rst_n]
