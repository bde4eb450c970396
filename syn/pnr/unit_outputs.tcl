# =============================================================================
# unit_outputs.tcl : drivers of unit outputs kept through the floorplan
# =============================================================================

source [file join [file dirname [info script]] unit_ports.tcl]

# The floorplan stage removes logic whose outputs nothing reads, and with the
# units kept as modules that reaches across unit ports. tqm_tim does not read
# seg.rd_data[55:53], so the read path of those bits in the context store
# was removed, then its write path, and then the drivers of
# seg.wr_data[55:53] in tqm_tim, which left outputs of both units undriven.
# Every driver of a unit output is therefore kept while the floorplan stage
# runs and released after it, so that later steps may still size it.
proc hold_unit_outputs {} {
  set held {}
  foreach pin [unit_output_pins] {
    foreach driver [unit_pin_drivers $pin] {
      if {![$driver isDoNotTouch]} {
        $driver setDoNotTouch 1
        lappend held $driver
      }
    }
  }
  set ::unit_output_drivers $held
  puts "unit_outputs: [llength $held] drivers of unit outputs held"
}

proc release_unit_outputs {} {
  foreach inst $::unit_output_drivers {
    $inst setDoNotTouch 0
  }
  puts "unit_outputs: [llength $::unit_output_drivers] drivers of unit outputs released"
}
