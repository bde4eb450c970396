# =============================================================================
# grid_check.tcl : supply connections of the macros and the rows
# =============================================================================

# Writes grid_<net>.rpt for each supply net that has faults, and returns a
# dict of figures for the summary: faults of each net, macros whose M4 pins
# have no via to the grid, and the fewest such vias on any macro and net.
proc grid_figures {reports_dir} {
  set block [ord::get_db_block]
  set figures {}

  # Connection of every shape and every instance pin
  foreach net {VDD VSS} {
    set report $reports_dir/grid_$net.rpt
    file delete -force $report
    if {[catch {check_power_grid -net $net -error_file $report}]} {
      set faults 0
      if {[file exists $report]} {
        set handle [open $report]
        set faults [regexp -all -line {^violation type:} [read $handle]]
        close $handle
      }
      dict set figures grid_faults_$net [expr {max($faults, 1)}]
    } else {
      dict set figures grid_faults_$net 0
    }
  }

  # Vias from the M5 straps down to the M4 pins of each macro
  set macros {}
  foreach inst [$block getInsts] {
    if {[$inst isBlock]} {
      lappend macros $inst [$inst getBBox]
    }
  }
  set counts {}
  foreach net {VDD VSS} {
    foreach {inst box} $macros {
      dict set counts [$inst getName] $net 0
    }
    foreach swire [[$block findNet $net] getSWires] {
      foreach sbox [$swire getWires] {
        if {![$sbox isVia]} {
          continue
        }
        set via [$sbox getTechVia]
        if {$via eq "NULL"} {
          set via [$sbox getBlockVia]
        }
        if {[[$via getBottomLayer] getName] ne "M4"} {
          continue
        }
        set x [expr {([$sbox xMin] + [$sbox xMax]) / 2}]
        set y [expr {([$sbox yMin] + [$sbox yMax]) / 2}]
        foreach {inst box} $macros {
          if {$x >= [$box xMin] && $x <= [$box xMax] && $y >= [$box yMin] && $y <= [$box yMax]} {
            dict set counts [$inst getName] $net [expr {[dict get $counts [$inst getName] $net] + 1}]
            break
          }
        }
      }
    }
  }
  set unfed 0
  set fewest -1
  dict for {name per_net} $counts {
    set least [expr {min([dict get $per_net VDD], [dict get $per_net VSS])}]
    if {$least == 0} {
      incr unfed
    }
    if {$fewest < 0 || $least < $fewest} {
      set fewest $least
    }
  }
  dict set figures grid_macros_unfed $unfed
  dict set figures grid_macro_vias_min [expr {max($fewest, 0)}]

  # Vias that the grid step could not place, counted by grid_vias.tcl
  set handle [open $reports_dir/grid_vias.txt]
  lassign [read $handle] key failed
  close $handle
  dict set figures grid_failed_vias $failed
  return $figures
}
