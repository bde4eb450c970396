// =============================================================================
// tqm_rcv_pkg.sv : recovery block states and constants
// =============================================================================

package tqm_rcv_pkg;
  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Frequency detector
  // ---------------------------------------------------------------------------
  localparam int unsigned LFd = 9;  // input strobe to next state
  localparam int unsigned FdPowerW = 32;
  localparam int unsigned FdGainW = 15;
  localparam int unsigned FdShiftW = 5;
  localparam int unsigned FdFreqW = 24;  // cycles per symbol at 2^-16
  localparam int unsigned FdCohW = 26;
  localparam int unsigned FdCountW = 11;
  localparam int unsigned FdErrW = 16;
  localparam int unsigned FdRingW = 26;
  localparam int unsigned FdScaleW = 11;
  localparam int unsigned FdLevelW = 26;

  localparam int unsigned FdLockRun = 1024;  // symbols above the coherence level
  localparam int unsigned FdPowShift = 6;
  localparam int unsigned FdFrqShift = 4;
  localparam int unsigned FdCohShift = 10;
  localparam int unsigned FdNormBase = 3;  // u RMS near 2^12

  localparam logic [FdPowerW-1:0] FdPowerReset = 32'h0100_0000;
  localparam logic [FdGainW-1:0] FdGainReset = 15'd32268;
  localparam logic [FdShiftW-1:0] FdShiftReset = 5'd15;

  typedef struct packed {
    cplx_t                     wprev;
    logic signed [DataW-1:0]   pfreq;
    logic signed [DataW-1:0]   pcoh;
    logic [FdPowerW-1:0]       power;
    logic [FdGainW-1:0]        gain;
    logic [FdShiftW-1:0]       shift;
    logic signed [FdFreqW-1:0] freq;
    logic signed [FdCohW-1:0]  coh;
    logic [FdCountW-1:0]       count;
  } fd_state_t;

  localparam int unsigned FdStateW = $bits(fd_state_t);

  function automatic fd_state_t fd_state_reset();
    fd_state_t state;
    state       = '0;
    state.power = FdPowerReset;
    state.gain  = FdGainReset;
    state.shift = FdShiftReset;
    return state;
  endfunction

  // Ring radius in normalized units, mag2(u) at 2^24 per Es
  function automatic logic [FdRingW-1:0] fd_ring(input qam_e qam);
    case (qam)
      QAM16:   return FdRingW'(23488102);
      QAM32:   return FdRingW'(25165824);
      QAM64:   return FdRingW'(26364197);
      QAM128:  return FdRingW'(25779625);
      default: return FdRingW'(27830441);
    endcase
  endfunction

  function automatic logic [FdScaleW-1:0] fd_scale(input qam_e qam);
    case (qam)
      QAM16:   return FdScaleW'(62);
      QAM32:   return FdScaleW'(251);
      QAM64:   return FdScaleW'(97);
      QAM128:  return FdScaleW'(598);
      default: return FdScaleW'(121);
    endcase
  endfunction

  function automatic logic [FdLevelW-1:0] fd_level(input qam_e qam);
    case (qam)
      QAM16:   return FdLevelW'(171993);
      QAM32:   return FdLevelW'(42469);
      QAM64:   return FdLevelW'(109629);
      QAM128:  return FdLevelW'(17858);
      default: return FdLevelW'(88413);
    endcase
  endfunction

  // round(2^15 / sqrt((1 + (f + 1/2) / 16) 2^odd))
  function automatic logic [FdGainW-1:0] fd_rsqrt(input logic odd, input logic [3:0] frac);
    logic [FdGainW-1:0] table_even[16];
    logic [FdGainW-1:0] table_odd [16];
    table_even = '{
        15'd32268,
        15'd31332,
        15'd30474,
        15'd29682,
        15'd28949,
        15'd28268,
        15'd27632,
        15'd27038,
        15'd26481,
        15'd25956,
        15'd25462,
        15'd24994,
        15'd24552,
        15'd24132,
        15'd23733,
        15'd23354
    };
    table_odd = '{
        15'd22817,
        15'd22155,
        15'd21548,
        15'd20988,
        15'd20470,
        15'd19988,
        15'd19539,
        15'd19119,
        15'd18725,
        15'd18354,
        15'd18004,
        15'd17674,
        15'd17361,
        15'd17064,
        15'd16782,
        15'd16514
    };
    return odd ? table_odd[frac] : table_even[frac];
  endfunction

  // ---------------------------------------------------------------------------
  // Sweep control
  // ---------------------------------------------------------------------------
  localparam int unsigned LSweep = 5;  // input strobe to offset
  localparam int unsigned TSweepWr = 3;  // entry write, cycles after the strobe
  localparam int unsigned SweepPos = 32;
  localparam int unsigned SweepPosW = 5;
  localparam int unsigned SweepCountW = 22;
  localparam int unsigned SweepOffW = 17;  // cycles per symbol at 2^-16

  typedef struct packed {
    logic [SweepPos-1:0]         skip;
    logic [SweepCountW-1:0]      count;
    logic signed [SweepOffW-1:0] offset;
    logic [SweepPosW-1:0]        pos;
    logic                        pass;
    logic                        good;
    logic                        seen;
  } sweep_entry_t;

  // ---------------------------------------------------------------------------
  // Phase-jump detector
  // ---------------------------------------------------------------------------
  localparam int unsigned LJump = 5;
  localparam int unsigned JumpTaps = 6;  // stored symbols and the window
  localparam int unsigned JumpW = 12;  // narrowed phase and slicer error
  localparam int unsigned JumpNarrow = 2;
  localparam int unsigned JumpSquareW = 2 * JumpW;
  localparam int unsigned JumpEnergyShift = 4;
  localparam int unsigned JumpEnergyW = 20;  // up to 2^19
  localparam int unsigned JumpSumW = 22;  // six energies
  localparam int unsigned JumpMagShift = 8;
  localparam int unsigned JumpMagW = 28;  // M with 8 fraction bits
  localparam int unsigned JumpTurnW = 20;  // A with 8 fraction bits
  localparam int unsigned JumpLimitW = 34;  // K M' up to 36 x 2^27
  localparam int unsigned JumpFactorW = 6;  // threshold K M' / 256
  localparam int unsigned JumpTurnFactor = 2;  // a turn exceeds 2 A' / 256
  localparam int unsigned JumpFloor = 256;
  localparam int unsigned JumpCell = 1024;  // u of an error of one grid unit
  localparam int unsigned JumpArm = 1024;
  localparam int unsigned JumpFillW = 11;
  localparam int unsigned JumpHoldOff = 16;
  localparam int unsigned JumpHoldW = 5;
  localparam int unsigned JumpWatch = 6;  // symbols after the first crossing
  localparam int unsigned JumpWatchW = 3;

  typedef struct packed {
    logic [JumpTaps-1:0][JumpW-1:0]       x;      // entry 0 newest
    logic [JumpTaps-1:0][JumpEnergyW-1:0] u;
    logic [JumpMagW-1:0]                  mag;
    logic [JumpTurnW-1:0]                 turn;
    logic [JumpSumW-1:0]                  peak;
    logic                                 up;
    logic                                 valid;
    logic [JumpWatchW-1:0]                watch;
    logic [JumpHoldW-1:0]                 hold;
    logic [JumpFillW-1:0]                 fill;
  } jump_state_t;

  localparam int unsigned JumpStateW = $bits(jump_state_t);

  function automatic logic [JumpFactorW-1:0] jump_factor(input qam_e qam);
    case (qam)
      QAM16:        return JumpFactorW'(28);
      QAM32, QAM64: return JumpFactorW'(36);
      default:      return JumpFactorW'(29);
    endcase
  endfunction

  // Direction only where a turn of the outer points follows the decision
  function automatic logic jump_dir_qam(input qam_e qam);
    return qam inside {QAM16, QAM64};
  endfunction

endpackage
