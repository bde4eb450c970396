// =============================================================================
// tqm_tim_pkg.sv : timing recovery context and constants
// =============================================================================

package tqm_tim_pkg;

  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned LineLen = MfTaps - 1;  // matched-filter delay line
  localparam int unsigned FracW = 24;  // fraction of a position
  localparam int unsigned PosW = TimNcoW;  // U8.24 position
  localparam int unsigned MuW = 16;  // interpolation phase
  localparam int unsigned IntegW = 32;  // integrator, 2^-32 samples
  localparam int unsigned IntegShift = 8;  // integrator to step units
  localparam int unsigned GedShift = 14;  // detector product to error
  localparam int unsigned ErrW = 16;
  localparam int unsigned GainW = 5;

  localparam logic [PosW-1:0] StepMin = 32'h0100_0000;  // 1 sample
  localparam logic [PosW-1:0] StepMax = 32'h0C00_0000;  // 12 samples

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic signed [IntegW-1:0] integ_t;
  typedef cplx_t [LineLen-1:0] line_t;  // line[0] newest
  typedef cplx_t [LineLen-2:0] used_t;  // entries the on-time vector uses
  typedef cplx_t [MfTaps-1:0] mf_vec_t;  // newest first

  // ---------------------------------------------------------------------------
  // Context segments, loop state and matched-filter line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cplx_t            prev;   // scaled on-time sample of the last symbol
    integ_t           integ;
    logic [PosW-1:0]  step;
    logic [FracW-1:0] frac;
  } tim_ctx_t;

  localparam int unsigned TimCtxW = $bits(tim_ctx_t);
  localparam int unsigned TimLineW = $bits(line_t);

endpackage
