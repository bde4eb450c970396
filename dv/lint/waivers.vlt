// =============================================================================
// waivers.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Package constants
// The package holds the constants of every unit, so any one build leaves
// some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tqm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/car/tqm_rcv_pkg.sv"

// Fixed-cycle strobes
// These valid strobes are read by the bound checkers only, because their
// consumers act on fixed cycles after issue.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tqm_mixwin_if.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tqm_err_if.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tqm_coarse_if.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tqm_seg_if.sv" -match "*'rd_valid'*"
