# =============================================================================
# grid.tcl : power grid of the core and the RAM macros
# =============================================================================

# -----------------------------------------------------------------------------
# Supply nets
# -----------------------------------------------------------------------------
add_global_connection -net VDD -inst_pattern .* -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern .* -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------
# Rails on M1 and M2 under every row, straps on M5 and M6 at a 5.4 um pitch
define_pdn_grid -name core -voltage_domains CORE -pins M6
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12  -spacing 0.072 -pitch 5.4 -offset 0.300
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# The macros' supply pins are M4 rows, reached from the M5 straps that cross
# them. macro_snap.tcl keeps the straps off the macro edges, where a via
# would cover only the end of a pin. The macro grid keeps no halo of its own,
# because a strap that lay partly inside such a halo lost its vias down to
# the rails beside the macro. The rows already keep MACRO_ROWS_HALO off every
# macro. A macro turned by 90 degrees gets no grid, and the grid check fails
# on it.
define_pdn_grid -name macro -voltage_domains CORE -macro -default \
  -orient {R0 R180 MX MY} -halo {0 0 0 0}
add_pdn_connect -grid macro -layers {M4 M5}
