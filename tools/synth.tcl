# =============================================================================
# synth.tcl : gatesyn synthesis of the top level
# =============================================================================

# -----------------------------------------------------------------------------
# Settings from the Makefile
# -----------------------------------------------------------------------------
foreach name {TOP SDC FILE_LIST LIBS MACROS DONT_USE RESET THREADS OUT_DIR} {
  if {![info exists ::env(SYNTH_$name)]} {
    error "SYNTH_$name is not set"
  }
  set $name $::env(SYNTH_$name)
}

# Endpoints within this slack of failing are listed in near.txt
set near_slack 150
if {[info exists ::env(SYNTH_NEAR_SLACK)]} {
  set near_slack $::env(SYNTH_NEAR_SLACK)
}

# -----------------------------------------------------------------------------
# File list reader
# -----------------------------------------------------------------------------
# Only plain source paths, -f and +define+ are taken, so that an option which
# would change the build elsewhere is never dropped here without notice.
proc read_file_list {path} {
  set sources {}
  set defines {}
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*} $line {} line
    lappend words {*}$line
  }
  close $handle

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f {
        incr index
        lassign [read_file_list [lindex $words $index]] nested_sources nested_defines
        lappend sources {*}$nested_sources
        lappend defines {*}$nested_defines
      }
      +define+* {
        lappend defines {*}[lrange [split $word +] 2 end]
      }
      -* - +* {
        error "$path: option $word is not supported"
      }
      default {
        lappend sources $word
      }
    }
  }
  return [list $sources $defines]
}

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------
set_thread_count $THREADS
read_liberty {*}$LIBS
set_dont_use $DONT_USE

lassign [read_file_list $FILE_LIST] sources defines
set rtl_options [list -top $TOP]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach macro $MACROS {
  lappend rtl_options -blackbox $macro
}
# A unit taken as its own top gets the parameters that the top level gives it
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend rtl_options -parameter $parameter
  }
}
# Black boxes with parameters are named by their values, because the
# equivalence checker refuses parameters on an instance of the netlist
if {[info exists ::env(SYNTH_BOXES_BY_PARAMETERS)] && $::env(SYNTH_BOXES_BY_PARAMETERS) eq "1"} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options $sources

# A run for the area of each unit keeps the named units apart
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}

set_design_rules -same_polarity
set_reset_inputs $RESET
read_sdc $SDC

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
file mkdir $OUT_DIR

# A run for the equivalence check keeps its inner stages and the reference
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
  write_reference -findings $OUT_DIR/$TOP.ref.findings $OUT_DIR/$TOP.ref.v
} else {
  synthesize
}

write_netlist $OUT_DIR/$TOP.v
report_results                                                      > $OUT_DIR/results.txt
report_checks -path_count 20                                        > $OUT_DIR/timing.txt
report_checks -path_count 100000 -slack_max 0 -format end           > $OUT_DIR/failing.txt
report_checks -path_count 100000 -slack_max $near_slack -format end > $OUT_DIR/near.txt
report_cell_usage                                                   > $OUT_DIR/cells.txt
report_memories                                                     > $OUT_DIR/memories.txt
report_check_types -violators                                       > $OUT_DIR/design_rules.txt

puts [format "worst setup slack: %.1f ps" [worst_slack -max]]
puts [format "cells: %d" [llength [get_cells -hierarchical *]]]
