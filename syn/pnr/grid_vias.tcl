# =============================================================================
# grid_vias.tcl : vias of the power grid that could not be made
# =============================================================================

# pdngen lists the vias that it could not place only on a build of its own,
# so the grid is taken up and built again from the same definitions. The
# count goes to grid_vias.txt, which the final report reads.
set failed_report $::env(REPORTS_DIR)/grid_failed_vias.rpt
file delete -force $failed_report
pdngen -ripup
pdngen -failed_via_report $failed_report

set failed 0
if {[file exists $failed_report]} {
  set handle [open $failed_report]
  set failed [regexp -all -line {^violation type:} [read $handle]]
  close $handle
}
set handle [open $::env(REPORTS_DIR)/grid_vias.txt w]
puts $handle "grid_failed_vias $failed"
close $handle
