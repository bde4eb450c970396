# =============================================================================
# macro_snap.tcl : move each RAM macro clear of the M5 straps
# =============================================================================

# The M5 straps of the grid run in VSS and VDD pairs on a fixed pitch from
# the core edge (grid.tcl). A pair that crosses a macro edge covers only the
# end of the macro's M4 supply pins, where no via fits. Each macro is moved
# sideways by the least amount, at most half a pitch, that leaves every edge
# clear of the pairs, inside the core and off the other macros.
# Pair pitch, start of the first pair from the core edge and pair width, um
proc clear_of_straps {left right core_left} {
  set pitch  5.4
  set start  0.24
  set width  0.312
  set margin 0.3
  foreach edge [list $left $right] {
    set phase [expr {fmod($edge - $core_left - $start, $pitch)}]
    if {$phase < 0} {
      set phase [expr {$phase + $pitch}]
    }
    if {$phase < $width + $margin || $phase > $pitch - $margin} {
      return 0
    }
  }
  return 1
}

set strap_pitch 5.4
set step        0.054

set block [ord::get_db_block]
lassign [ord::get_core_area] core_left core_bottom core_right core_top

set macros {}
foreach inst [$block getInsts] {
  if {[$inst isBlock]} {
    lappend macros $inst
  }
}

set moved 0
foreach inst $macros {
  set box [$inst getBBox]
  set left   [ord::dbu_to_microns [$box xMin]]
  set right  [ord::dbu_to_microns [$box xMax]]
  set bottom [ord::dbu_to_microns [$box yMin]]
  set top    [ord::dbu_to_microns [$box yMax]]
  set chosen ""
  for {set count 0} {$count * $step <= $strap_pitch / 2 && $chosen eq ""} {incr count} {
    foreach shift [list [expr {$count * $step}] [expr {-$count * $step}]] {
      set new_left [expr {$left + $shift}]
      set new_right [expr {$right + $shift}]
      if {$new_left < $core_left || $new_right > $core_right} {
        continue
      }
      if {![clear_of_straps $new_left $new_right $core_left]} {
        continue
      }
      set overlap 0
      foreach other $macros {
        if {$other eq $inst} {
          continue
        }
        set other_box [$other getBBox]
        if {$new_left < [ord::dbu_to_microns [$other_box xMax]] &&
            $new_right > [ord::dbu_to_microns [$other_box xMin]] &&
            $bottom < [ord::dbu_to_microns [$other_box yMax]] &&
            $top > [ord::dbu_to_microns [$other_box yMin]]} {
          set overlap 1
          break
        }
      }
      if {!$overlap} {
        set chosen $shift
        break
      }
    }
  }
  if {$chosen eq ""} {
    error "macro_snap: no place clear of the straps for [$inst getName]"
  }
  if {$chosen != 0} {
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + [ord::microns_to_dbu $chosen]}] $y
    $inst setPlacementStatus FIRM
    incr moved
  }
}
puts "macro_snap: $moved of [llength $macros] macros moved clear of the straps"
