// =============================================================================
// tqm_err_if.sv : equalizer update errors
// =============================================================================

interface tqm_err_if;
  import tqm_pkg::*;

  // Strobe for the bound checkers, the consumer works on fixed cycles
  logic  valid;
  cplx_t ffe;  // slicer error rotated back into the FFE domain
  cplx_t dfe;  // slicer error in the derotated domain

  modport src(output valid, output ffe, output dfe);
  modport dst(input valid, input ffe, input dfe);
endinterface
