# =============================================================================
# final_report.tcl : figures of the routed block for the pass check
# =============================================================================

source [file join [file dirname [info script]] grid_check.tcl]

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
# Top-level nets of the written netlist
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] unit_inputs.tcl]
puts $summary [format "unit_net_faults %d" [unit_net_faults]]

# -----------------------------------------------------------------------------
# Slack at each corner, picoseconds
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_%s     %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_%s      %.1f" $corner [worst_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Power grid
# -----------------------------------------------------------------------------
dict for {key value} [grid_figures $::env(REPORTS_DIR)] {
  puts $summary [format "%-20s %d" $key $value]
}

# -----------------------------------------------------------------------------
# Hold buffers
# -----------------------------------------------------------------------------
# Each buffer that hold repair added is counted by what drives its chain and
# what the chain feeds, in pnr_hold.txt.
proc is_hold_buffer {inst} {
  return [regexp {(^|/)hold[0-9]+$} [$inst getName]]
}

proc net_driver {net} {
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      return [list port [$bterm getName]]
    }
  }
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return [list pin $iterm]
    }
  }
  return [list none {}]
}

proc source_kind {inst} {
  while {1} {
    set input {}
    foreach iterm [$inst getITerms] {
      if {[$iterm isInputSignal]} {
        set input [$iterm getNet]
      }
    }
    if {$input eq "" || $input eq "NULL"} {
      return undriven
    }
    lassign [net_driver $input] kind driver
    if {$kind eq "port"} {
      return [expr {$driver eq "rst_n" ? "reset input" : "data input"}]
    }
    if {$kind eq "none"} {
      return undriven
    }
    set inst [$driver getInst]
    if {![is_hold_buffer $inst]} {
      break
    }
  }
  if {[$inst isBlock]} {
    return "macro output"
  }
  if {[[$inst getMaster] isSequential]} {
    return register
  }
  return logic
}

proc sink_kind {inst} {
  set kinds {}
  foreach iterm [$inst getITerms] {
    if {![$iterm isOutputSignal] || [$iterm getNet] eq "NULL"} {
      continue
    }
    set net [$iterm getNet]
    if {[llength [$net getBTerms]] > 0} {
      lappend kinds "output port"
    }
    foreach sink [$net getITerms] {
      set sink_inst [$sink getInst]
      if {$sink_inst eq $inst || ![$sink isInputSignal]} {
        continue
      }
      if {[is_hold_buffer $sink_inst]} {
        lappend kinds [sink_kind $sink_inst]
      } elseif {[$sink_inst isBlock]} {
        lappend kinds "macro input"
      } elseif {[[$sink_inst getMaster] isSequential]} {
        lappend kinds register
      } else {
        lappend kinds logic
      }
    }
  }
  foreach kind {"macro input" "output port" register logic} {
    if {$kind in $kinds} {
      return $kind
    }
  }
  return none
}

set hold_count 0
set hold_paths {}
foreach inst [$block getInsts] {
  if {![is_hold_buffer $inst]} {
    continue
  }
  incr hold_count
  dict incr hold_paths "[source_kind $inst] -> [sink_kind $inst]"
}
puts $summary [format "hold_buffers %d" $hold_count]
close $summary

set hold_table [open $::env(REPORTS_DIR)/pnr_hold.txt w]
foreach {path count} [lsort -stride 2 -index 1 -integer -decreasing $hold_paths] {
  puts $hold_table [format "%8d  %s" $count $path]
}
close $hold_table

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
report_checks -path_delay min -corner BC -group_path_count 5 \
  -fields {slew cap fanout} >> $paths_path
report_checks -path_delay max -corner WC -fields {slew cap fanout} >> $paths_path
