// =============================================================================
// waivers.f : slang lint waivers
// =============================================================================

// Package constants
// The package holds the constants, types and helpers of every unit, so any
// one build leaves some of them unused.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

// Signedness
// Datapath words are stored unsigned in packed structs and read back as two's
// complement on purpose, so sign changes alone are not reported. Width
// conversions stay checked.
-Wno-sign-conversion

// Variables set and never read
// A few interface fields and tie-off vectors are written for a reader that a
// reduced build leaves out. Verilator's UNUSEDSIGNAL check still reports every
// unused signal, with its own per-signal waivers, so slang does not report
// them again.
-Wno-unused-but-set-variable
