# =============================================================================
# wiring.tcl : opens left in a routed layout
# =============================================================================

# check_wiring is the router's own check of every net's metal for opens and
# dead ends. It finds an open in a net that has some wire, which a count of
# nets without wire misses.
read_db $::env(PNR_LAYOUT)
set faults [check_wiring]

set handle [open $::env(PNR_WIRING_REPORT) w]
puts $handle "opens $faults"
close $handle
