# =============================================================================
# hold_paths.tcl : where the hold buffers of a routed block stand
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# -----------------------------------------------------------------------------
# Path ends
# -----------------------------------------------------------------------------
proc end_kind {pin} {
  if {[get_property $pin is_port]} {
    if {[get_property $pin name] eq "rst_n"} {
      return "reset input"
    }
    return [expr {[get_property $pin direction] eq "input" ? "data input" : "output port"}]
  }
  set cell [get_property [get_property $pin instance] liberty_cell]
  if {[string match fake* [get_property $cell name]]} {
    return macro
  }
  return register
}

proc unit_of {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set name [get_property $pin full_name]
  set parts [split $name /]
  return [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
}

# Clock network delays of the launching and the capturing register
proc clock_delays {through} {
  sta::redirect_string_begin
  report_checks -through $through -path_delay min -corner BC
  set text [sta::redirect_string_end]
  set delays {}
  foreach {line delay} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+clock network delay} $text] {
    lappend delays $delay
  }
  return $delays
}

# -----------------------------------------------------------------------------
# Sample of the hold buffers
# -----------------------------------------------------------------------------
# The earliest path through every STRIDE-th hold buffer is read at BC, the
# corner that sets hold.
set stride 20
if {[info exists ::env(HOLD_STRIDE)]} {
  set stride $::env(HOLD_STRIDE)
}
set buffers {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {(^|/)hold[0-9]+$} [$inst getName]]} {
    lappend buffers [$inst getName]
  }
}
set kinds {}
set skews {}
set crossing 0
set sampled 0
for {set index 0} {$index < [llength $buffers]} {incr index $stride} {
  set name [lindex $buffers $index]
  set input [get_pins -of_objects [get_cells $name] -filter "direction == input"]
  set path [lindex [find_timing_paths -through $input -path_delay min -corner BC] 0]
  if {$path eq ""} {
    dict incr kinds "untimed"
    incr sampled
    continue
  }
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  set kind "[end_kind $start] -> [end_kind $end]"
  dict incr kinds $kind
  if {$kind eq "register -> register"} {
    set delays [clock_delays $input]
    if {[llength $delays] == 2} {
      lappend skews [expr {[lindex $delays 1] - [lindex $delays 0]}]
    }
  }
  if {[unit_of $start] ne [unit_of $end]} {
    incr crossing
  }
  incr sampled
}

set handle [open $::env(REPORTS_DIR)/pnr_hold_paths.txt w]
puts $handle [format "hold buffers %d, sampled %d (one in %d)" [llength $buffers] $sampled $stride]
puts $handle [format "sampled paths between units or ports %d" $crossing]
# Clock arrival at the capturing register less that at the launching one
if {[llength $skews] > 0} {
  set skews [lsort -real $skews]
  set later [llength [lmap skew $skews {expr {$skew > 0 ? 1 : [continue]}}]]
  puts $handle [format "register pairs: capture clock later by %.0f ps at the median, %.0f ps at most, in %d of %d" \
    [lindex $skews [expr {[llength $skews] / 2}]] [lindex $skews end] $later [llength $skews]]
}
foreach {kind count} [lsort -stride 2 -index 1 -integer -decreasing $kinds] {
  puts $handle [format "%8d  %s" $count $kind]
}
close $handle
