# =============================================================================
# keep_unit_outputs.tcl : keep unit outputs that nothing reads
# =============================================================================

source [file join [file dirname [info script]] unit_ports.tcl]

# The flow removes logic whose outputs nothing reads. A unit output that the
# receiving unit does not read would lose its driver, and the routed unit
# would then differ from its RTL at its own port. The driver of every net
# without a load is kept, and with it the logic in front of it.
set kept 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND CLOCK}} {
    continue
  }
  if {[llength [$net getBTerms]] > 0} {
    continue
  }
  set driver ""
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver [$iterm getInst]
    } elseif {[$iterm isInputSignal]} {
      incr loads
    }
  }
  if {$driver ne "" && $loads == 0 && ![$driver isBlock]} {
    $driver setDoNotTouch 1
    incr kept
  }
}
puts "keep_unit_outputs: $kept drivers without a load kept"

# A driver whose net also has loads inside its unit is not covered above,
# and steps that rebuild the logic of that unit dropped one (the inverter
# of csr.cfg_shadow[4225] in tqm_reg, which no cell of the context store
# reads). So the driver of every unit output that no cell outside its unit
# reads is kept as well.
proc read_outside_unit {modnet} {
  if {[llength [$modnet getITerms]] > 0} {
    return 1
  }
  foreach bterm [$modnet getBTerms] {
    if {[$bterm getIoType] ne "INPUT"} {
      return 1
    }
  }
  foreach pin [$modnet getModITerms] {
    if {[unit_pin_is_input $pin] && [llength [unit_pin_cells $pin]] > 0} {
      return 1
    }
  }
  return 0
}

set kept 0
foreach pin [unit_output_pins] {
  if {[$pin getModNet] ne "NULL" && [read_outside_unit [$pin getModNet]]} {
    continue
  }
  foreach driver [unit_pin_drivers $pin] {
    if {![$driver isDoNotTouch]} {
      $driver setDoNotTouch 1
      incr kept
    }
  }
}
puts "keep_unit_outputs: $kept drivers of unit outputs that no other cell reads kept"
