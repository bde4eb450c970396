// =============================================================================
// tqm_coarse_if.sv : coarse mixer frequency for the channel's next symbol
// =============================================================================

interface tqm_coarse_if;
  import tqm_pkg::*;

  // Strobe for the bound checkers, the consumer works on fixed cycles
  logic                        valid;
  logic signed [PhaseAccW-1:0] freq;  // cycles per input sample, 2^-24

  modport src(output valid, output freq);
  modport dst(input valid, input freq);
endinterface
