# =============================================================================
# final_report.tcl : figures of the routed block for the pass check
# =============================================================================

set summary_path $::env(REPORTS_DIR)/pnr_summary.txt
set summary [open $summary_path w]
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Taps, fillers and end caps are left out of the count and of the area.
set cell_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_* $type] || [string match ENDCAP* $type]} {
    continue
  }
  if {[$inst isBlock]} {
    incr macro_count
  } else {
    incr cell_count
  }
  set width  [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set cell_area [expr {$cell_area + $width * $height}]
}
lassign [ord::get_core_area] core_x0 core_y0 core_x1 core_y1
set core_area [expr {($core_x1 - $core_x0) * ($core_y1 - $core_y0)}]

puts $summary [format "cells        %d" $cell_count]
puts $summary [format "macros       %d" $macro_count]
puts $summary [format "area         %.1f" $cell_area]
puts $summary [format "core_area    %.1f" $core_area]
puts $summary [format "utilisation  %.1f" [expr {100.0 * $cell_area / $core_area}]]

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary [format "unrouted     %d" $unrouted]

# -----------------------------------------------------------------------------
# Slack at each corner, picoseconds
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_%s     %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_%s      %.1f" $corner [worst_slack -min -corner $corner]]
}
close $summary

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
set paths_path $::env(REPORTS_DIR)/pnr_paths.txt
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 \
    -format end >> $paths_path
  report_checks -path_delay min -corner $corner -group_path_count 20 \
    -format end >> $paths_path
}
report_checks -path_delay max -corner WC -fields {slew cap fanout} >> $paths_path
