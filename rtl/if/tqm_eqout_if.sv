// =============================================================================
// tqm_eqout_if.sv : equalizer output
// =============================================================================

interface tqm_eqout_if;
  import tqm_pkg::*;

  logic  valid;
  cplx_t ffe;  // z', FFE and DFE before derotation

  modport src(output valid, output ffe);
  modport dst(input valid, input ffe);
endinterface
