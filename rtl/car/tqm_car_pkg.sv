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
  localparam int unsigned SlopeW = 24;  // cycles per symbol per symbol 2^-32
  localparam int unsigned SlopeShift = 6;
  localparam int unsigned SlopeAvgShift = 10;  // slope averages for the coast
  localparam int unsigned FreqAvgShift = 10;  // integrator averages for the coast
  localparam int unsigned SlopeAgree = 4096;  // coast on the averages within this of S

  // Aid shift a_f, the integrator takes fd_err 2^(16 - a_f). The cross
  // constellations get no aid (0).
  function automatic int unsigned fd_aid_shift(input qam_e qam);
    case (qam)
      QAM16:   return 10;
      QAM32:   return 0;
      QAM64:   return 10;
      QAM128:  return 0;
      default: return 11;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Loop gains
  // ---------------------------------------------------------------------------
  // A rounding shift of 32 or more turns every 2^8 mant pd into 0, so the
  // shifts of the loop are limited at 32 and need one bit more than the
  // register fields.
  localparam int unsigned LoopShiftW = ShiftW + 1;
  localparam int unsigned LoopShiftMax = 32;

  typedef struct packed {
    logic [LoopShiftW-1:0] ki_shift;
    logic [MantW-1:0]      ki_mant;
    logic [LoopShiftW-1:0] kp_shift;
    logic [MantW-1:0]      kp_mant;
  } loop_gain_t;

  function automatic logic [LoopShiftW-1:0] move_shift(input logic [ShiftW-1:0] shift,
                                                       input int offset);
    int moved;
    moved = int'(shift) + offset;
    if (moved < 0) return '0;
    if (moved > LoopShiftMax) return LoopShiftW'(LoopShiftMax);
    return LoopShiftW'(moved);
  endfunction

  // Shift changes by slot: CAR_FD at 128-QAM narrows, CAR_DD in LOCKED and
  // WARM widens
  function automatic loop_gain_t loop_gain(input cfg_car_gain_t gain, input qam_e qam,
                                           input car_mode_e mode, input sup_state_e state);
    int kp_offset;
    int ki_offset;
    kp_offset = 0;
    ki_offset = 0;
    if (mode == CAR_FD && qam == QAM128) begin
      kp_offset = 2;
      ki_offset = 4;
    end else if (mode == CAR_DD && state inside {SUP_LOCKED, SUP_WARM}) begin
      kp_offset = -1;
      ki_offset = -2;
    end
    return
    '{
        ki_shift: move_shift(gain.ki_shift, ki_offset),
        ki_mant: gain.ki_mant,
        kp_shift: move_shift(gain.kp_shift, kp_offset),
        kp_mant: gain.kp_mant
    }
    ;
  endfunction

  // ---------------------------------------------------------------------------
  // Context segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tqm_rcv_pkg::jump_state_t  jump;
    tqm_rcv_pkg::fd_state_t    fd;
    logic                      jump_valid;
    logic                      jump_dir;
    logic                      jump_seen;
    logic signed [FreqW-1:0]   freq_avg2;
    logic signed [FreqW-1:0]   freq_avg1;
    logic signed [SlopeW-1:0]  slope_avg2;
    logic signed [SlopeW-1:0]  slope_avg1;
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
