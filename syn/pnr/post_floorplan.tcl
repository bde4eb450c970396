# =============================================================================
# post_floorplan.tcl : hooks behind the floorplan stage
# =============================================================================

set pnr_scripts [file dirname [info script]]
source $pnr_scripts/all_paths.tcl
release_unit_outputs
