// =============================================================================
// tqm_sup_pkg.sv : sequencer context and state modes
// =============================================================================

package tqm_sup_pkg;

  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TimerW = 24;
  localparam int unsigned HoldW = 8;
  localparam int unsigned DivW = 9;
  localparam int unsigned FrozenW = 12;

  typedef logic [TimerW-1:0] timer_t;

  // ---------------------------------------------------------------------------
  // Counts and thresholds
  // ---------------------------------------------------------------------------
  localparam timer_t AcqSettle = 24'd2048;  // ACQUIRE symbols before the hand-over
  localparam logic [15:0] AcqMargin = 16'd768;  // hand-over 3 dB below the lock MER
  localparam timer_t AcqFine = 24'd2048;  // ACQUIRE symbols before the fine CMA step
  localparam timer_t TrackFine = 24'd3000;  // TRACK symbols before the fine LMS step
  localparam timer_t TrackFail = 24'd3072;  // TRACK symbols before a window can fail it
  localparam timer_t TrackFail256 = 24'd4096;  // the same at 256-QAM
  localparam timer_t WarmHold = 24'd512;  // WARM symbols on held coefficients
  localparam timer_t WarmSettle = 24'd1536;  // WARM symbols before a lock
  localparam timer_t WarmFail = 24'd2560;  // WARM symbols before a window can fail it
  localparam logic [DivW-1:0] DivRun = 9'd256;  // diverged symbols to COLD
  localparam logic [15:0] TapHigh = 16'd16384;  // tap energy 4.0
  localparam logic [15:0] TapLow = 16'd256;  // tap energy 1/16
  localparam logic [15:0] CostHigh = 16'd16384;  // half the CMA cost range

  // ---------------------------------------------------------------------------
  // Modes of each state
  // ---------------------------------------------------------------------------
  // The timer is the count that the channel's next symbol reads, so a mode
  // that changes at count N first applies to the symbol with that count.
  // The DFE line needs no decisions, so the DFE runs in every active state.
  function automatic mode_t state_mode(input sup_state_e state, input timer_t timer,
                                       input logic freeze, input logic reseed);
    mode_t mode;
    mode.state  = state;
    mode.freeze = freeze;
    mode.reseed = reseed;
    case (state)
      SUP_ACQUIRE: begin
        mode.eq_mode  = EQ_CMA;
        mode.dfe_on   = 1'b1;
        mode.car_mode = CAR_FD;
        mode.fine     = (timer >= AcqFine);
      end
      SUP_TRACK: begin
        mode.eq_mode  = EQ_LMS;
        mode.dfe_on   = 1'b1;
        mode.car_mode = CAR_DD;
        mode.fine     = (timer >= TrackFine);
      end
      SUP_LOCKED: begin
        mode.eq_mode  = EQ_LMS;
        mode.dfe_on   = 1'b1;
        mode.car_mode = CAR_DD;
        mode.fine     = 1'b1;
      end
      SUP_WARM: begin
        mode.eq_mode  = (timer >= WarmHold) ? EQ_LMS : EQ_HOLD;
        mode.dfe_on   = 1'b1;
        mode.car_mode = (timer >= WarmHold) ? CAR_DD : CAR_FD;
        mode.fine     = 1'b1;
      end
      default: begin
        mode.eq_mode  = EQ_HOLD;
        mode.dfe_on   = 1'b0;
        mode.car_mode = CAR_HOLD;
        mode.fine     = 1'b0;
      end
    endcase
    return mode;
  endfunction

  // ---------------------------------------------------------------------------
  // Context segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    timer_t             timer;
    logic [HoldW-1:0]   hold;
    logic [DivW-1:0]    div;
    logic [FrozenW-1:0] frozen;
    logic               band;
  } sup_ctx_t;

  localparam int unsigned SupCtxW = $bits(sup_ctx_t);

endpackage
