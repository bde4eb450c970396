// =============================================================================
// tqm_mixwin_if.sv : mixed interpolation window to the interpolator
// =============================================================================

interface tqm_mixwin_if;
  import tqm_pkg::*;

  // Strobe for the bound checkers, the consumer works on fixed cycles
  logic       valid;
  mix_t [3:0] smp;  // oldest first

  modport src(output valid, output smp);
  modport dst(input valid, input smp);
endinterface
