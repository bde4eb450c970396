# =============================================================================
# keep_unit_outputs.tcl : keep unit outputs that nothing reads
# =============================================================================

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
