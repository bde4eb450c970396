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
    input logic diff_dfe_valid,
    input logic diff_ffe_valid,
    input logic coef_dfe_valid,
    input logic coef_ffe_valid,

    input lane_res_t [EqLanes-1:0] grad,
    input logic                    apply_dfe,
    input logic                    apply_ffe,
    input logic                    limit_dfe,
    input logic      [        7:0] dfe_limit,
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

  // c - rnd(g, s) = asr(2c - h, 1), later saturated to the coefficient width
  function automatic step_w_t apply_step(input logic signed [CoefW-1:0] coef, input step_w_t step);
    twice_t twice;
    twice = (TwiceW'(coef) <<< 1) - TwiceW'(step);
    return StepW'(twice >>> 1);
  endfunction

  typedef struct packed {
    logic                    sat;
    logic signed [CoefW-1:0] value;
  } clamped_t;

  // Out of range when the bits above the coefficient differ from its sign
  function automatic clamped_t clamp(input step_w_t next);
    logic [StepW-CoefW:0] top;
    top = next[StepW-1:CoefW-1];
    if (top != '0 && top != '1) return '{sat: 1'b1, value: next[StepW-1] ? CoefMin : CoefMax};
    return '{sat: 1'b0, value: CoefW'(next)};
  endfunction

  // The tap limit lies inside the coefficient range, so it is compared with
  // the unsaturated value, beside the saturation and not after it.
  function automatic logic signed [CoefW-1:0] limit_tap(
      input step_w_t next, input logic signed [CoefW-1:0] saturated, input logic on,
      input step_w_t high, input step_w_t low);
    if (on && next > high) return CoefW'(high);
    if (on && next < low) return CoefW'(low);
    return saturated;
  endfunction

  // ---------------------------------------------------------------------------
  // Step shift
  // ---------------------------------------------------------------------------
  // A step is cleared where no update applies, which leaves the coefficient
  // as read and never saturates it.
  step_t   [DfeTaps-1:0] step_dfe_q;
  step_t   [FfeTaps-1:0] step_ffe_q;
  logic                  limit_q;
  step_w_t               limit_high_q;
  step_w_t               limit_low_q;

  always_ff @(posedge clk) begin
    if (step_dfe_valid) begin
      limit_q      <= limit_dfe;
      limit_high_q <= StepW'({dfe_limit, DfeLimitShift'(0)});
      limit_low_q  <= -StepW'({dfe_limit, DfeLimitShift'(0)});
      for (int tap = 0; tap < DfeTaps; tap++) begin
        step_dfe_q[tap].i <= apply_dfe ? half_step(grad[tap].i, shift_dfe) : '0;
        step_dfe_q[tap].q <= apply_dfe ? half_step(grad[tap].q, shift_dfe) : '0;
      end
    end
    if (step_ffe_valid) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        step_ffe_q[tap].i <= apply_ffe ? half_step(grad[tap].i, shift_ffe) : '0;
        step_ffe_q[tap].q <= apply_ffe ? half_step(grad[tap].q, shift_ffe) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Difference stage
  // ---------------------------------------------------------------------------
  step_t [DfeTaps-1:0] diff_dfe_q;
  step_t [FfeTaps-1:0] diff_ffe_q;

  always_ff @(posedge clk) begin
    if (diff_dfe_valid) begin
      for (int tap = 0; tap < DfeTaps; tap++) begin
        diff_dfe_q[tap].i <= apply_step(coef_old.dfe[tap].i, step_dfe_q[tap].i);
        diff_dfe_q[tap].q <= apply_step(coef_old.dfe[tap].q, step_dfe_q[tap].q);
      end
    end
    if (diff_ffe_valid) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        diff_ffe_q[tap].i <= apply_step(coef_old.ffe[tap].i, step_ffe_q[tap].i);
        diff_ffe_q[tap].q <= apply_step(coef_old.ffe[tap].q, step_ffe_q[tap].q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // New coefficients
  // ---------------------------------------------------------------------------
  clamped_t [DfeTaps-1:0][1:0] clamped_dfe;
  clamped_t [FfeTaps-1:0][1:0] clamped_ffe;
  logic                        sat_dfe;
  logic                        sat_ffe;
  logic                        sat_dfe_q;

  always_comb begin
    sat_dfe = 1'b0;
    for (int tap = 0; tap < DfeTaps; tap++) begin
      clamped_dfe[tap][0] = clamp(diff_dfe_q[tap].i);
      clamped_dfe[tap][1] = clamp(diff_dfe_q[tap].q);
      sat_dfe = sat_dfe | clamped_dfe[tap][0].sat | clamped_dfe[tap][1].sat;
    end
    sat_ffe = 1'b0;
    for (int tap = 0; tap < FfeTaps; tap++) begin
      clamped_ffe[tap][0] = clamp(diff_ffe_q[tap].i);
      clamped_ffe[tap][1] = clamp(diff_ffe_q[tap].q);
      sat_ffe = sat_ffe | clamped_ffe[tap][0].sat | clamped_ffe[tap][1].sat;
    end
  end

  // The DFE row is ready a cycle ahead of the FFE row, in time for the DFE
  // filter operands.
  always_ff @(posedge clk) begin
    if (coef_dfe_valid) begin
      for (int tap = 0; tap < DfeTaps; tap++) begin
        coef_new.dfe[tap].i <= limit_tap(
            diff_dfe_q[tap].i, clamped_dfe[tap][0].value, limit_q, limit_high_q, limit_low_q
        );
        coef_new.dfe[tap].q <= limit_tap(
            diff_dfe_q[tap].q, clamped_dfe[tap][1].value, limit_q, limit_high_q, limit_low_q
        );
      end
      sat_dfe_q <= sat_dfe;
    end
    if (coef_ffe_valid) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        coef_new.ffe[tap].i <= clamped_ffe[tap][0].value;
        coef_new.ffe[tap].q <= clamped_ffe[tap][1].value;
      end
      coef_sat <= sat_dfe_q | sat_ffe;
    end
  end

endmodule
