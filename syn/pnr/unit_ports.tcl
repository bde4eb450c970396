# =============================================================================
# unit_ports.tcl : ports of the units kept as modules
# =============================================================================

proc unit_pin_is_input {pin} {
  return [expr {[[$pin getChildModBTerm] getIoType] eq "INPUT"}]
}

# Cells inside the unit on the net of one of its pins
proc unit_pin_cells {pin} {
  set inner [$pin getChildModNet]
  if {$inner eq "NULL"} {
    return {}
  }
  return [$inner getITerms]
}

# Cells inside the unit that drive the net of one of its pins
proc unit_pin_drivers {pin} {
  set drivers {}
  foreach iterm [unit_pin_cells $pin] {
    if {[$iterm isOutputSignal]} {
      lappend drivers [$iterm getInst]
    }
  }
  return $drivers
}

# Output pins of every unit that have a net inside their unit
proc unit_output_pins {} {
  set pins {}
  foreach unit_inst [[[ord::get_db_block] getTopModule] getChildren] {
    foreach pin [$unit_inst getModITerms] {
      if {[[$pin getChildModBTerm] getIoType] eq "OUTPUT" && [$pin getChildModNet] ne "NULL"} {
        lappend pins $pin
      }
    }
  }
  return $pins
}
