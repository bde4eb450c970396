// =============================================================================
// tqm_tim_loop.sv : Gardner detector and timing loop filter
// =============================================================================

// Each input is read in one cycle of the slot, named after issue in the port
// groups below. The scaled pair enters at TAgcOut and need leaves at TNeed.
module tqm_tim_loop
  import tqm_pkg::*;
  import tqm_tim_pkg::*;
(
    input logic clk,

    // cycle 29
    input pair_t scaled,
    input cplx_t prev,

    // cycle 32
    input logic [GainW-1:0] kp_shift,
    input logic [GainW-1:0] ki_shift,

    // cycle 33
    input logic                     freeze,
    input logic signed [IntegW-1:0] integ,

    // cycle 35
    input logic [PosW-1:0] tim_step,

    // cycle 37
    input logic [FracW-1:0] frac_next,

    // integ_next from cycle 34, step_next from 37, need from 38
    output logic signed [IntegW-1:0] integ_next,
    output logic        [  PosW-1:0] step_next,
    output logic        [ NeedW-1:0] need
);

  localparam int unsigned DetW = 2 * DataW + 1;  // 33
  localparam int unsigned WideW = ErrW + FracW;  // 40
  localparam int unsigned SumW = IntegW + 1;
  localparam int unsigned RawW = PosW + 2;  // signed step sum

  localparam logic signed [ErrW-1:0] EMax = ErrW'(2 ** (ErrW - 1) - 1);
  localparam logic signed [DetW-1:0] EMaxDet = DetW'(EMax);
  localparam logic signed [DetW-1:0] EMinDet = -DetW'(2 ** (ErrW - 1));
  localparam logic signed [SumW-1:0] IntMax = SumW'(2 ** (IntegW - 1) - 1);
  localparam logic signed [SumW-1:0] IntMin = -SumW'(2 ** (IntegW - 1));
  localparam logic signed [WideW-1:0] WideMax = WideW'(IntMax);
  localparam logic signed [WideW-1:0] WideMin = WideW'(IntMin);
  localparam logic signed [RawW-1:0] RawMin = RawW'({1'b0, StepMin});
  localparam logic signed [RawW-1:0] RawMax = RawW'({1'b0, StepMax});

  localparam int unsigned Digits = (DataW + 1) / 2;

  typedef logic [RawW-1:0] word_t;

  // A sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  logic signed [DataW-1:0] d_i, d_q, mid_i, mid_q;
  logic signed [DataW:0] diff_i, diff_q;

  assign diff_i = (DataW + 1)'(prev.i) - (DataW + 1)'(scaled.on.i);
  assign diff_q = (DataW + 1)'(prev.q) - (DataW + 1)'(scaled.on.q);

  always_ff @(posedge clk) begin
    d_i   <= DataW'(diff_i >>> 1);
    d_q   <= DataW'(diff_q >>> 1);
    mid_i <= scaled.mid.i;
    mid_q <= scaled.mid.q;
  end

  logic [Digits-1:0][2:0] mid_i_digits, mid_q_digits;
  csa_t prod_i_next, prod_q_next;
  csa_t prod_i, prod_q;

  tqm_booth #(
      .Width(DataW)
  ) u_mid_i_digits (
      .value (mid_i),
      .negate(1'b0),
      .digits(mid_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_mid_q_digits (
      .value (mid_q),
      .negate(1'b0),
      .digits(mid_q_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (RawW)
  ) u_prod_i (
      .x     (d_i),
      .digits(mid_i_digits),
      .sum   (prod_i_next.sum),
      .carry (prod_i_next.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (RawW)
  ) u_prod_q (
      .x     (d_q),
      .digits(mid_q_digits),
      .sum   (prod_q_next.sum),
      .carry (prod_q_next.carry)
  );

  always_ff @(posedge clk) begin
    prod_i <= prod_i_next;
    prod_q <= prod_q_next;
  end

  logic signed [DetW-1:0] raw;
  csa_t raw_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t raw_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_csa #(
      .Width(RawW),
      .Terms(4)
  ) u_raw_csa (
      .terms({prod_i, prod_q}),
      .sum  (raw_pair.sum),
      .carry(raw_pair.carry)
  );

  tqm_add_split #(
      .Width(RawW)
  ) u_raw_add (
      .a       (raw_pair.sum),
      .b       (raw_pair.carry),
      .carry_in(1'b0),
      .sum     (raw_sum)
  );

  always_ff @(posedge clk) begin
    raw <= DetW'(raw_sum);
  end

  // Error and loop shifts
  logic signed [ DetW-1:0] err_wide;
  logic signed [ ErrW-1:0] err;
  logic signed [WideW-1:0] int_shifted;
  logic signed [IntegW-1:0] int_step, prop_step;

  assign err_wide = raw >>> GedShift;
  assign err = (err_wide > EMaxDet) ? EMax :
               (err_wide < EMinDet) ? ErrW'(EMinDet) : ErrW'(err_wide);
  assign int_shifted = $signed({err, {FracW{1'b0}}}) >>> ki_shift;

  always_ff @(posedge clk) begin
    if (int_shifted > WideMax) begin
      int_step <= IntegW'(WideMax);
    end else if (int_shifted < WideMin) begin
      int_step <= IntegW'(WideMin);
    end else begin
      int_step <= IntegW'(int_shifted);
    end
    prop_step <= $signed({err, {(IntegW - ErrW) {1'b0}}}) >>> kp_shift;
  end

  // ---------------------------------------------------------------------------
  // Integrator, correction and step
  // ---------------------------------------------------------------------------
  logic signed [  SumW-1:0] int_sum;
  logic signed [IntegW-1:0] prop_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                    int_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_add_split #(
      .Width(RawW)
  ) u_int_add (
      .a       (RawW'(integ)),
      .b       (RawW'(int_step)),
      .carry_in(1'b0),
      .sum     (int_raw)
  );

  assign int_sum = SumW'(int_raw);

  always_ff @(posedge clk) begin
    if (freeze) begin
      integ_next <= integ;
    end else if (int_sum > IntMax) begin
      integ_next <= IntegW'(IntMax);
    end else if (int_sum < IntMin) begin
      integ_next <= IntegW'(IntMin);
    end else begin
      integ_next <= IntegW'(int_sum);
    end
    prop_hold <= freeze ? '0 : prop_step;
  end

  logic signed [  SumW-1:0] corr_sum;
  logic signed [IntegW-1:0] corr;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                    corr_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_add_split #(
      .Width(RawW)
  ) u_corr_add (
      .a       (RawW'(integ_next >>> IntegShift)),
      .b       (RawW'(prop_hold)),
      .carry_in(1'b0),
      .sum     (corr_raw)
  );

  assign corr_sum = SumW'(corr_raw);

  always_ff @(posedge clk) begin
    if (corr_sum > IntMax) begin
      corr <= IntegW'(IntMax);
    end else if (corr_sum < IntMin) begin
      corr <= IntegW'(IntMin);
    end else begin
      corr <= IntegW'(corr_sum);
    end
  end

  logic signed [RawW-1:0] step_raw;
  word_t                  step_sum;

  tqm_add_split #(
      .Width(RawW)
  ) u_step_add (
      .a       (RawW'(tim_step)),
      .b       (RawW'(corr)),
      .carry_in(1'b0),
      .sum     (step_sum)
  );

  always_ff @(posedge clk) begin
    step_raw <= step_sum;
  end

  always_ff @(posedge clk) begin
    if (step_raw < RawMin) begin
      step_next <= StepMin;
    end else if (step_raw > RawMax) begin
      step_next <= StepMax;
    end else begin
      step_next <= PosW'($unsigned(step_raw));
    end
  end

  // ---------------------------------------------------------------------------
  // Samples needed by the next symbol
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] reach;

  assign reach = {8'd3, frac_next} + {step_next[PosW-2:0], 1'b0};

  always_ff @(posedge clk) begin
    need <= NeedW'(reach >> FracW);
  end

endmodule
