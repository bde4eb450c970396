# =============================================================================
# clock_roots.tcl : one clock buffer at the root of each unit
# =============================================================================

# Each unit gets a buffer that drives every clock pin inside it, placed at
# the centre of those pins and kept from later steps. Without it the tree of
# one unit (tqm_car) hung from a top-level leaf by one net spread over the
# unit, and its registers saw the clock 300 to 600 ps after the rest of the
# design. Hold repair then padded every path into that unit. Behind the root
# buffer each unit has a clock net of its own, and the tree balances the nine
# roots against the registers of the top level.
set root_cell BUFx24_ASAP7_75t_R

set block [ord::get_db_block]
foreach unit_inst [[$block getTopModule] getChildren] {
  set unit [$unit_inst getName]
  set net [get_nets -quiet $unit/clk]
  if {$net eq ""} {
    error "clock_roots: $unit has no clk net"
  }

  # Clock pins of the unit and their centre
  set loads {}
  set kept {}
  set sum_x 0.0
  set sum_y 0.0
  foreach pin [get_pins -of_objects $net -filter "direction == input"] {
    if {[get_property $pin is_hierarchical]} {
      continue
    }
    lappend loads $pin
    set inst [$block findInst [get_full_name [get_property $pin instance]]]
    lassign [$inst getLocation] x y
    set sum_x [expr {$sum_x + $x}]
    set sum_y [expr {$sum_y + $y}]
    if {[$inst isDoNotTouch]} {
      lappend kept $inst
    }
  }
  if {[llength $loads] == 0} {
    error "clock_roots: $unit has no clock pin"
  }
  set centre_x [ord::dbu_to_microns [expr {round($sum_x / [llength $loads])}]]
  set centre_y [ord::dbu_to_microns [expr {round($sum_y / [llength $loads])}]]

  # Registers kept by keep_unit_outputs.tcl are released while their clock
  # pins move to the new net.
  foreach inst $kept {
    $inst setDoNotTouch 0
  }
  set root [insert_buffer -buffer_cell $root_cell -load_pins $loads \
              -location [list $centre_x $centre_y] \
              -buffer_name clock_root -net_name clock_root]
  foreach inst $kept {
    $inst setDoNotTouch 1
  }
  set_dont_touch $root
  puts [format "clock_roots: %s, %d clock pins behind %s at (%.1f, %.1f)" \
          $unit [llength $loads] [get_full_name $root] $centre_x $centre_y]
}

detailed_placement
