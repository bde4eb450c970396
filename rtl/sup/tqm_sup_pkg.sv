// =============================================================================
// tqm_sup_pkg.sv : sequencer context and state modes
// =============================================================================

package tqm_sup_pkg;

  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BelowW = 8;
  localparam int unsigned TimerW = 24;
  localparam int unsigned HoldW = 8;
  localparam int unsigned DivW = 9;
  localparam int unsigned FrozenW = 12;

  localparam logic [BelowW:0] AcqRun = 9'd256;  // low-error symbols to TRACK
  localparam logic [TimerW-1:0] WarmSettle = 24'd1024;  // WARM symbols before a lock
  localparam logic [DivW-1:0] DivRun = 9'd256;  // diverged symbols to COLD
  localparam logic [15:0] TapHigh = 16'd16384;  // tap energy 4.0
  localparam logic [15:0] TapLow = 16'd256;  // tap energy 1/16
  localparam logic [15:0] CostHigh = 16'd16384;  // half the CMA cost range

  // ---------------------------------------------------------------------------
  // Modes of each state
  // ---------------------------------------------------------------------------
  function automatic mode_t state_mode(input sup_state_e state, input logic freeze,
                                       input logic reseed);
    mode_t mode;
    mode.state      = state;
    mode.freeze     = freeze;
    mode.reseed     = reseed;
    mode.sweep_next = (state == SUP_COLD);
    mode.sweep_skip = 1'b0;
    case (state)
      SUP_ACQUIRE: begin
        mode.eq_mode  = EQ_CMA;
        mode.dfe_on   = 1'b0;
        mode.car_mode = CAR_FD;
      end
      SUP_TRACK, SUP_LOCKED, SUP_WARM: begin
        mode.eq_mode  = EQ_LMS;
        mode.dfe_on   = 1'b1;
        mode.car_mode = CAR_DD;
      end
      default: begin
        mode.eq_mode  = EQ_HOLD;
        mode.dfe_on   = 1'b0;
        mode.car_mode = CAR_HOLD;
      end
    endcase
    return mode;
  endfunction

  // ---------------------------------------------------------------------------
  // Context segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BelowW-1:0]  below;
    logic [TimerW-1:0]  timer;
    logic [HoldW-1:0]   hold;
    logic [DivW-1:0]    div;
    logic [FrozenW-1:0] frozen;
  } sup_ctx_t;

  localparam int unsigned SupCtxW = $bits(sup_ctx_t);

endpackage
