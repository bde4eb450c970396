// =============================================================================
// tqm_eq_update.sv : LMS and CMA coefficient update
// =============================================================================

module tqm_eq_update
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic clk,

    input logic step_dfe_valid,
    input logic step_ffe_valid,
    input logic coef_valid,

    input lane_res_t [EqLanes-1:0] grad,
    input logic                    apply_dfe,
    input logic                    apply_ffe,
    input logic      [        4:0] shift_dfe,
    input logic      [        4:0] shift_ffe,

    input  coef_row_t coef_old,
    output coef_row_t coef_new,
    output logic      coef_sat
);

  typedef logic signed [StepW-1:0] step_w_t;

  localparam step_w_t StepMax = StepW'(2 ** (StepW - 1) - 1);
  localparam step_w_t StepMin = StepW'(-(2 ** (StepW - 1)));

  typedef struct packed {
    step_w_t q;
    step_w_t i;
  } step_t;

  typedef struct packed {
    logic  sat;
    coef_t coef;
  } next_t;

  // Step h = asr(g, s - 1), or 2g for s = 0, clamped to StepW bits. The clamp
  // changes no result, because any clamped step saturates the coefficient.
  function automatic step_w_t half_step(input lane_w_t grad_part, input logic [4:0] shift);
    logic signed [LaneW:0] shifted;
    if (shift == 5'd0) shifted = (LaneW + 1)'(grad_part) <<< 1;
    else shifted = (LaneW + 1)'(grad_part) >>> (shift - 5'd1);
    if (shifted > (LaneW + 1)'(StepMax)) return StepMax;
    if (shifted < (LaneW + 1)'(StepMin)) return StepMin;
    return StepW'(shifted);
  endfunction

  localparam int unsigned TwiceW = StepW + 2;

  typedef logic signed [TwiceW-1:0] twice_t;

  // c - rnd(g, s) = asr(2c - h, 1), then saturated to the coefficient width
  typedef struct packed {
    logic                    sat;
    logic signed [CoefW-1:0] value;
  } stepped_t;

  function automatic stepped_t apply_step(input logic signed [CoefW-1:0] coef, input step_w_t step);
    twice_t                      twice;
    logic signed [    StepW-1:0] next;
    logic        [StepW-CoefW:0] top;
    twice = (TwiceW'(coef) <<< 1) - TwiceW'(step);
    next  = StepW'(twice >>> 1);
    top   = next[StepW-1:CoefW-1];

    // Out of range when the bits above the coefficient differ from its sign
    if (top != '0 && top != '1) return '{sat: 1'b1, value: next[StepW-1] ? CoefMin : CoefMax};
    return '{sat: 1'b0, value: CoefW'(next)};
  endfunction

  function automatic next_t next_coef(input coef_t coef, input step_t step, input logic apply);
    stepped_t next_i;
    stepped_t next_q;
    next_t    result;
    next_i        = apply_step(coef.i, step.i);
    next_q        = apply_step(coef.q, step.q);
    result.coef.i = apply ? next_i.value : coef.i;
    result.coef.q = apply ? next_q.value : coef.q;
    result.sat    = apply & (next_i.sat | next_q.sat);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Step shift
  // ---------------------------------------------------------------------------
  step_t [DfeTaps-1:0] step_dfe_q;
  step_t [FfeTaps-1:0] step_ffe_q;
  logic                apply_dfe_q;
  logic                apply_ffe_q;

  always_ff @(posedge clk) begin
    if (step_dfe_valid) begin
      for (int tap = 0; tap < DfeTaps; tap++) begin
        step_dfe_q[tap].i <= half_step(grad[tap].i, shift_dfe);
        step_dfe_q[tap].q <= half_step(grad[tap].q, shift_dfe);
      end
      apply_dfe_q <= apply_dfe;
    end
    if (step_ffe_valid) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        step_ffe_q[tap].i <= half_step(grad[tap].i, shift_ffe);
        step_ffe_q[tap].q <= half_step(grad[tap].q, shift_ffe);
      end
      apply_ffe_q <= apply_ffe;
    end
  end

  // ---------------------------------------------------------------------------
  // New coefficients
  // ---------------------------------------------------------------------------
  next_t [DfeTaps-1:0] next_dfe;
  next_t [FfeTaps-1:0] next_ffe;
  logic  [DfeTaps-1:0] sat_dfe;
  logic  [FfeTaps-1:0] sat_ffe;

  always_comb begin
    for (int tap = 0; tap < DfeTaps; tap++) begin
      next_dfe[tap] = next_coef(coef_old.dfe[tap], step_dfe_q[tap], apply_dfe_q);
      sat_dfe[tap]  = next_dfe[tap].sat;
    end
    for (int tap = 0; tap < FfeTaps; tap++) begin
      next_ffe[tap] = next_coef(coef_old.ffe[tap], step_ffe_q[tap], apply_ffe_q);
      sat_ffe[tap]  = next_ffe[tap].sat;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      for (int tap = 0; tap < DfeTaps; tap++) coef_new.dfe[tap] <= next_dfe[tap].coef;
      for (int tap = 0; tap < FfeTaps; tap++) coef_new.ffe[tap] <= next_ffe[tap].coef;
      coef_sat <= |sat_dfe | |sat_ffe;
    end
  end

endmodule
