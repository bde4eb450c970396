# =============================================================================
# pnr_settings.tcl : laypnr settings kept in the design
# =============================================================================

# Units keep their ports and resets their gates, so that every routed unit
# can be proved against its RTL in place
set_opt_config -keep_module_ports 1 -keep_reset_gates 1
