// =============================================================================
// tqm_car_pkg.sv : carrier recovery types and constants
// =============================================================================

package tqm_car_pkg;
  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned FreqW = 32;  // loop integrator, cycles per symbol 2^-32
  localparam int unsigned CoarseW = 32;  // coarse frequency, cycles per sample 2^-32
  localparam int unsigned CoarseFracW = CoarseW - PhaseAccW;  // bits below the mixer word
  localparam int unsigned PhaseIdxW = 12;  // table index over one turn
  localparam int unsigned TrigW = 16;  // cosine and sine, 1.0 is 2^14
  localparam int unsigned TrigShift = 14;
  localparam int unsigned PdW = 16;  // phase detector output
  localparam int unsigned MantW = 8;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned RateW = 16;

  localparam int unsigned PdDdShift = 4;
  localparam int unsigned PdFdShift = 3;
  localparam int unsigned GainBase = 8;  // loop products are scaled by 2^8
  localparam int unsigned DcoShift = FreqW - PhaseAccW;
  localparam int unsigned OffloadOff = 31;  // offload shift that disables it

  // ---------------------------------------------------------------------------
  // Recovery paths
  // ---------------------------------------------------------------------------
  localparam int unsigned FdErrFrac = 16;  // fd_err, cycles per symbol at 2^-16
  localparam int unsigned FdAidShiftMin = 10;
  localparam int unsigned FdTermW = tqm_rcv_pkg::FdErrW + FdErrFrac - FdAidShiftMin;
  localparam int unsigned FdAidLevel = 3;  // aid runs while C < 3 K_f
  localparam int unsigned FdAidLevelW = tqm_rcv_pkg::FdCohW;
  localparam int unsigned SlopeW = 24;  // cycles per symbol per symbol 2^-32
  localparam int unsigned SlopeShift = 6;

  // Aid shift a_f, the integrator takes fd_err 2^(16 - a_f)
  function automatic int unsigned fd_aid_shift(input qam_e qam);
    case (qam)
      QAM16:   return 10;
      QAM32:   return 12;
      QAM64:   return 10;
      QAM128:  return 14;
      default: return 10;
    endcase
  endfunction

  // Coherence level of the aid, a constant per constellation
  function automatic logic [FdAidLevelW-1:0] fd_aid_level(input qam_e qam);
    case (qam)
      QAM16:   return FdAidLevelW'(FdAidLevel * tqm_rcv_pkg::fd_level(QAM16));
      QAM32:   return FdAidLevelW'(FdAidLevel * tqm_rcv_pkg::fd_level(QAM32));
      QAM64:   return FdAidLevelW'(FdAidLevel * tqm_rcv_pkg::fd_level(QAM64));
      QAM128:  return FdAidLevelW'(FdAidLevel * tqm_rcv_pkg::fd_level(QAM128));
      default: return FdAidLevelW'(FdAidLevel * tqm_rcv_pkg::fd_level(QAM256));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Context segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tqm_rcv_pkg::jump_state_t  jump;
    tqm_rcv_pkg::fd_state_t    fd;
    logic                      jump_dir;
    logic                      jump_seen;
    logic signed [SlopeW-1:0]  slope;
    logic signed [CoarseW-1:0] save_coarse;
    logic signed [FreqW-1:0]   save_fine;
    logic signed [CoarseW-1:0] coarse;
    logic signed [FreqW-1:0]   integ;
    logic [PhaseAccW-1:0]      phi;
  } car_ctx_t;

  localparam int unsigned CarCtxW = $bits(car_ctx_t);

  // ---------------------------------------------------------------------------
  // Slot stages
  // ---------------------------------------------------------------------------
  // Slot fields travel in stages of one slot period. Stage k holds a slot
  // from cycle 4k+1 to 4k+4 after its issue.
  localparam int unsigned CarStages = (TCarWr - 1) / SlotCycles + 1;

  function automatic int unsigned stage_at(input int unsigned cycle);
    return (cycle - 1) / SlotCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Reduced-constellation detector
  // ---------------------------------------------------------------------------
  localparam int unsigned FdRadiusW = 9;
  localparam int unsigned FdGainW = 8;

  function automatic logic [FdRadiusW-1:0] fd_radius(input qam_e qam);
    case (qam)
      QAM16:   return FdRadiusW'(14);
      QAM32:   return FdRadiusW'(30);
      QAM64:   return FdRadiusW'(86);
      QAM128:  return FdRadiusW'(158);
      default: return FdRadiusW'(282);
    endcase
  endfunction

  function automatic logic [FdGainW-1:0] fd_gain(input qam_e qam);
    case (qam)
      QAM16:   return FdGainW'(3);
      QAM32:   return FdGainW'(5);
      QAM64:   return FdGainW'(24);
      QAM128:  return FdGainW'(36);
      default: return FdGainW'(21);
    endcase
  endfunction

endpackage
