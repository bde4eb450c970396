# =============================================================================
# unit_inputs.tcl : top-level nets of unit inputs that nothing reads
# =============================================================================

# A unit input that nothing inside its unit reads has no place in the flat
# netlist, which the steps change. When a step rebuffers or rebuilds the
# net that feeds it, the input stays on the old top-level net, and the
# written netlist leaves that net without a driver. The equivalence checker
# then refuses the cut netlists, because the boxed units are compared at all
# their pins.
# note_unit_inputs records the driver of every unit input from the
# synthesis netlist, and mend_unit_inputs puts each input that was left on a
# net without a driver on the net of its recorded driver before the netlist
# is written.

source [file join [file dirname [info script]] unit_ports.tcl]

# -----------------------------------------------------------------------------
# Ends of a top-level net
# -----------------------------------------------------------------------------
# Drivers of a top-level net, each as {port NAME}, {unit INSTANCE PIN} or
# {cell INSTANCE PIN}
proc top_net_drivers {modnet} {
  set drivers {}
  foreach bterm [$modnet getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      lappend drivers [list port [$bterm getName]]
    }
  }
  foreach pin [$modnet getModITerms] {
    if {![unit_pin_is_input $pin]} {
      lappend drivers [list unit [[$pin getParent] getName] [$pin getName]]
    }
  }
  foreach iterm [$modnet getITerms] {
    if {[$iterm isOutputSignal]} {
      lappend drivers [list cell [[$iterm getInst] getName] [[$iterm getMTerm] getName]]
    }
  }
  return $drivers
}

# Pin of a driver, or NULL where it is gone
proc driver_pin {driver} {
  set block [ord::get_db_block]
  lassign $driver kind name pin_name
  switch $kind {
    port {
      return [$block findBTerm $name]
    }
    unit {
      set unit_inst [[$block getTopModule] findModInst $name]
      return [expr {$unit_inst eq "NULL" ? "NULL" : [$unit_inst findModITerm $pin_name]}]
    }
    cell {
      set inst [$block findInst $name]
      return [expr {$inst eq "NULL" ? "NULL" : [$inst findITerm $pin_name]}]
    }
  }
  return NULL
}

proc feeds_unit {modnet} {
  foreach pin [$modnet getModITerms] {
    if {[unit_pin_is_input $pin]} {
      return 1
    }
  }
  return 0
}

# -----------------------------------------------------------------------------
# Record, ahead of the first step that changes the netlist
# -----------------------------------------------------------------------------
proc note_unit_inputs {} {
  set block [ord::get_db_block]
  set notes {}
  foreach unit_inst [[$block getTopModule] getChildren] {
    foreach pin [$unit_inst getModITerms] {
      set modnet [$pin getModNet]
      if {![unit_pin_is_input $pin] || $modnet eq "NULL"} {
        continue
      }
      set drivers [top_net_drivers $modnet]
      if {[llength $drivers] != 1} {
        error "unit_inputs: top-level net [$modnet getName] has [llength $drivers] drivers"
      }
      dict set notes [$unit_inst getName]/[$pin getName] [lindex $drivers 0]
    }
  }
  set old [odb::dbStringProperty_find $block unit_input_drivers]
  if {$old ne "NULL"} {
    odb::dbProperty_destroy $old
  }
  odb::dbStringProperty_create $block unit_input_drivers $notes
  puts "unit_inputs: drivers of [dict size $notes] unit inputs noted"
}

# -----------------------------------------------------------------------------
# Mend, ahead of the written netlist
# -----------------------------------------------------------------------------
# Module nets follow the flat nets, so pins are moved by name with
# connect_pin, which also takes a pin off its old net. Only pins with no
# cell behind them are moved, so that no flat net changes.
proc mend_unit_inputs {} {
  set block [ord::get_db_block]
  set property [odb::dbStringProperty_find $block unit_input_drivers]
  if {$property eq "NULL"} {
    error "unit_inputs: the design holds no record of the drivers of its unit inputs"
  }
  set notes [$property getValue]

  set left {}
  foreach modnet [[$block getTopModule] getModNets] {
    if {[feeds_unit $modnet] && [llength [top_net_drivers $modnet]] == 0} {
      lappend left $modnet
    }
  }

  set moved 0
  set made 0
  foreach modnet $left {
    foreach pin [$modnet getModITerms] {
      set pin_name [[$pin getParent] getName]/[$pin getName]
      if {[llength [unit_pin_cells $pin]] > 0} {
        error "unit_inputs: $pin_name is read inside its unit but its net has no driver"
      }
      if {![dict exists $notes $pin_name]} {
        error "unit_inputs: $pin_name is on a net without a driver and has no noted driver"
      }
      set driver [dict get $notes $pin_name]
      set source [driver_pin $driver]
      if {$source eq "NULL"} {
        error "unit_inputs: the driver of $pin_name ($driver) is gone"
      }

      # A unit output that lost its top-level net, because nothing read it any
      # more, gets a new one.
      set want [$source getModNet]
      if {$want eq "NULL"} {
        if {[lindex $driver 0] ne "unit"} {
          error "unit_inputs: the driver of $pin_name ($driver) has no net"
        }
        set new_name unit_input_$made
        incr made
        make_net $new_name
        if {![connect_pin $new_name [join [lrange $driver 1 2] /]]} {
          error "unit_inputs: no pin [join [lrange $driver 1 2] /]"
        }
        set want [$source getModNet]
      }
      if {![connect_pin [$want getName] $pin_name] || [$pin getModNet] ne $want} {
        error "unit_inputs: $pin_name did not move to [$want getName]"
      }
      incr moved
    }
  }
  puts "unit_inputs: [llength $left] top-level nets without a driver, $moved unit\
        inputs moved to the net of their noted driver, $made nets made for drivers\
        that had lost theirs"
}

# -----------------------------------------------------------------------------
# Check of the top level
# -----------------------------------------------------------------------------
# Counts the top-level nets that have loads and not exactly one driver,
# those whose cells and unit pins lie on more than one net of the flat
# netlist, and the unit outputs with no driver inside their unit.
proc unit_net_faults {} {
  set top [[ord::get_db_block] getTopModule]
  set faults 0
  foreach unit_inst [$top getChildren] {
    foreach pin [$unit_inst getModITerms] {
      if {[unit_pin_is_input $pin]} {
        continue
      }
      set inner [$pin getChildModNet]
      set driven [expr {[llength [unit_pin_drivers $pin]] > 0}]
      if {$inner ne "NULL"} {
        foreach port [$inner getModBTerms] {
          if {[$port getIoType] eq "INPUT"} {
            set driven 1
          }
        }
      }
      if {!$driven} {
        incr faults
        if {$faults <= 10} {
          puts "unit_inputs: unit output [$unit_inst getName]/[$pin getName] has no driver"
        }
      }
    }
  }
  foreach modnet [$top getModNets] {
    set loads 0
    set flat {}
    foreach iterm [$modnet getITerms] {
      if {[$iterm isInputSignal]} {
        incr loads
      }
      lappend flat [$iterm getNet]
    }
    foreach bterm [$modnet getBTerms] {
      if {[$bterm getIoType] ne "INPUT"} {
        incr loads
      }
      lappend flat [$bterm getNet]
    }
    foreach pin [$modnet getModITerms] {
      if {[unit_pin_is_input $pin]} {
        incr loads
      }
      foreach iterm [unit_pin_cells $pin] {
        lappend flat [$iterm getNet]
      }
    }
    set drivers [llength [top_net_drivers $modnet]]
    set nets [llength [lsort -unique $flat]]
    if {($loads > 0 && $drivers != 1) || $drivers > 1 || $nets > 1} {
      incr faults
      if {$faults <= 10} {
        puts "unit_inputs: top-level net [$modnet getName] has $loads loads,\
              $drivers drivers and $nets flat nets"
      }
    }
  }
  return $faults
}
