// =============================================================================
// tqm_agc_pkg.sv : gain control context and constants
// =============================================================================

package tqm_agc_pkg;

  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned GainAccW = 24;  // U6.18 accumulator
  localparam int unsigned GainW = 16;  // U6.10 applied gain
  localparam int unsigned GainFrac = 10;
  localparam int unsigned PowW = 32;
  localparam int unsigned ArmW = 11;
  localparam int unsigned ShortShift = 2;
  localparam int unsigned LongShift = 8;
  localparam int unsigned ErrW = 16;  // relative power error, Q4.11
  localparam int unsigned PnW = 16;
  localparam int unsigned RecipW = 16;
  localparam int unsigned LogW = 16;  // power report, U5.11
  localparam int unsigned CorrShift = 8;  // step of the correlation average
  localparam int unsigned TAgcCtx = TAgcRd + 1;  // context word after the read

  localparam logic [ArmW-1:0] ArmCount = 11'd1024;
  localparam logic [GainAccW-1:0] GainMin = 24'd256;
  localparam logic [GainAccW-1:0] GainMax = 24'hFF_FFFF;

  // ---------------------------------------------------------------------------
  // Constellation constants
  // ---------------------------------------------------------------------------
  // Rq = round(2^19 / Es) and G0 = 256 round(1024 sqrt(Es / 10))
  function automatic logic [RecipW-1:0] recip(input qam_e qam);
    case (qam)
      QAM16:   return 16'd52429;
      QAM32:   return 16'd26214;
      QAM64:   return 16'd12483;
      QAM128:  return 16'd6394;
      default: return 16'd3084;
    endcase
  endfunction

  function automatic logic [GainAccW-1:0] gain_reset(input qam_e qam);
    case (qam)
      QAM16:   return 24'd262144;
      QAM32:   return 24'd370688;
      QAM64:   return 24'd537344;
      QAM128:  return 24'd750592;
      default: return 24'd1080832;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Context segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GainAccW-1:0] gain;
    logic [PowW-1:0]     pshort;
    logic [PowW-1:0]     plong;
    logic [ArmW-1:0]     armed;
    cplx_t               prev_on;
    corr_t               corr;
  } agc_ctx_t;

  localparam int unsigned AgcCtxW = $bits(agc_ctx_t);

  // Band-edge correlation fields
  typedef struct packed {
    cplx_t prev_on;
    corr_t corr;
  } band_t;

endpackage
