# =============================================================================
# final_netlist.tcl : hooks ahead of the written layout and netlist
# =============================================================================

source [file join [file dirname [info script]] unit_inputs.tcl]
mend_unit_inputs
