// =============================================================================
// tqm_err_if.sv : equalizer update error
// =============================================================================

interface tqm_err_if;
  import tqm_pkg::*;

  // Strobe for the bound checkers, the consumer works on fixed cycles
  logic  valid;
  cplx_t ffe;  // slicer error rotated back into the equalizer domain

  modport src(output valid, output ffe);
  modport dst(input valid, input ffe);
endinterface
