# =============================================================================
# pre_floorplan.tcl : hooks ahead of the floorplan stage
# =============================================================================

set pnr_scripts [file dirname [info script]]
source $pnr_scripts/data_paths_only.tcl
source $pnr_scripts/keep_unit_outputs.tcl
source $pnr_scripts/unit_outputs.tcl
source $pnr_scripts/unit_inputs.tcl
hold_unit_outputs
note_unit_inputs
