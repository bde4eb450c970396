// =============================================================================
// tqm_car_loop.sv : carrier loop filter and DCO
// =============================================================================

module tqm_car_loop
  import tqm_pkg::*;
  import tqm_car_pkg::*;
(
    input  logic                        clk,
    input  logic signed [      PdW-1:0] pd,
    input  loop_gain_t                  gain,
    input  logic                        step,
    input  logic                        hold,
    input  logic signed [    FreqW-1:0] integ,
    input  logic        [PhaseAccW-1:0] phi,
    output logic signed [    FreqW-1:0] integ_q,
    output logic        [PhaseAccW-1:0] phi_q,
    output logic signed [    FreqW-1:0] integ_term_q
);

  localparam int unsigned ProdW = PdW + MantW + 1;
  localparam int unsigned ScaledW = ProdW + GainBase + 1;

  localparam int unsigned Digits = MantW / 2 + 1;

  typedef logic [ScaledW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic logic signed [ScaledW-1:0] round_const(input logic [LoopShiftW-1:0] shift);
    return shift == '0 ? '0 : ScaledW'(64'd1 << (shift - LoopShiftW'(1)));
  endfunction

  // ---------------------------------------------------------------------------
  // Gain products, 2^8 mant pd
  // ---------------------------------------------------------------------------
  logic signed [PdW+GainBase-1:0] pd_scaled;
  digits_t kp_digits;
  digits_t ki_digits;
  pair_t kp_prod;
  pair_t ki_prod;
  pair_t kp_prod_q;
  pair_t ki_prod_q;
  word_t kp_round_q;
  word_t ki_round_q;

  assign pd_scaled = {pd, GainBase'(0)};

  // Mantissas are unsigned, so each gets a zero sign bit
  tqm_booth #(
      .Width(MantW + 1)
  ) u_kp_digits (
      .value ({1'b0, gain.kp_mant}),
      .negate(1'b0),
      .digits(kp_digits)
  );

  tqm_booth #(
      .Width(MantW + 1)
  ) u_ki_digits (
      .value ({1'b0, gain.ki_mant}),
      .negate(1'b0),
      .digits(ki_digits)
  );

  tqm_mul_cs #(
      .XW    (PdW + GainBase),
      .Digits(Digits),
      .Width (ScaledW)
  ) u_kp_prod (
      .x     (pd_scaled),
      .digits(kp_digits),
      .sum   (kp_prod.sum),
      .carry (kp_prod.carry)
  );

  tqm_mul_cs #(
      .XW    (PdW + GainBase),
      .Digits(Digits),
      .Width (ScaledW)
  ) u_ki_prod (
      .x     (pd_scaled),
      .digits(ki_digits),
      .sum   (ki_prod.sum),
      .carry (ki_prod.carry)
  );

  // The gain is held for both cycles, so the rounding constants are decoded
  // beside the products.
  always_ff @(posedge clk) begin
    kp_prod_q  <= kp_prod;
    ki_prod_q  <= ki_prod;
    kp_round_q <= round_const(gain.kp_shift);
    ki_round_q <= round_const(gain.ki_shift);
  end

  // ---------------------------------------------------------------------------
  // Rounding shifts
  // ---------------------------------------------------------------------------
  logic signed [   ScaledW-1:0] kp_sum_q;
  logic signed [   ScaledW-1:0] ki_sum_q;
  logic        [ PhaseAccW-1:0] kp_term_q;
  logic signed [     FreqW-1:0] ki_term_q;
  logic        [LoopShiftW-1:0] kp_shift_q;
  logic        [LoopShiftW-1:0] ki_shift_q;
  pair_t                        kp_pair;
  pair_t                        ki_pair;
  word_t                        kp_sum;
  word_t                        ki_sum;

  tqm_csa #(
      .Width(ScaledW),
      .Terms(3)
  ) u_kp_csa (
      .terms({kp_prod_q, kp_round_q}),
      .sum  (kp_pair.sum),
      .carry(kp_pair.carry)
  );

  tqm_csa #(
      .Width(ScaledW),
      .Terms(3)
  ) u_ki_csa (
      .terms({ki_prod_q, ki_round_q}),
      .sum  (ki_pair.sum),
      .carry(ki_pair.carry)
  );

  tqm_add_split #(
      .Width(ScaledW)
  ) u_kp_add (
      .a       (kp_pair.sum),
      .b       (kp_pair.carry),
      .carry_in(1'b0),
      .sum     (kp_sum)
  );

  tqm_add_split #(
      .Width(ScaledW)
  ) u_ki_add (
      .a       (ki_pair.sum),
      .b       (ki_pair.carry),
      .carry_in(1'b0),
      .sum     (ki_sum)
  );

  always_ff @(posedge clk) begin
    kp_sum_q   <= kp_sum;
    ki_sum_q   <= ki_sum;
    kp_shift_q <= gain.kp_shift;
    ki_shift_q <= gain.ki_shift;

    kp_term_q  <= PhaseAccW'(kp_sum_q >>> kp_shift_q);
    ki_term_q  <= FreqW'(ki_sum_q >>> ki_shift_q);
  end

  assign integ_term_q = ki_term_q;

  // ---------------------------------------------------------------------------
  // Integrator and DCO phase
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfW = FreqW / 2;

  typedef struct packed {
    logic [PhaseAccW-1:0] sum;
    logic [PhaseAccW-1:0] carry;
  } phase_pair_t;

  logic                        step_q;
  logic signed [    FreqW-1:0] ki_step;
  logic        [PhaseAccW-1:0] prop;
  logic        [      HalfW:0] integ_low;
  logic        [   DcoShift:0] integ_frac;
  logic        [    HalfW-1:0] ki_high_q;
  logic                        low_carry_q;
  logic                        frac_carry_q;
  phase_pair_t                 phi_pair;
  phase_pair_t                 phi_pair_q;
  logic        [PhaseAccW-1:0] phi_next;

  assign ki_step    = hold ? '0 : ki_term_q;
  assign prop       = hold ? '0 : kp_term_q;

  // The 32-bit integrator add does not fit one cycle, so the lower half adds
  // at the step and the upper half one cycle later with the registered carry.
  // The integrator and the DCO phase are both complete by the context write.
  assign integ_low  = {1'b0, integ[HalfW-1:0]} + {1'b0, ki_step[HalfW-1:0]};

  // The DCO phase takes asr(I2, 8) as the upper words of the integrator and
  // its term, plus the carry out of their low 8 bits.
  assign integ_frac = {1'b0, integ[DcoShift-1:0]} + {1'b0, ki_step[DcoShift-1:0]};

  tqm_csa #(
      .Width(PhaseAccW),
      .Terms(4)
  ) u_phi_csa (
      .terms({phi, integ[FreqW-1:DcoShift], ki_step[FreqW-1:DcoShift], prop}),
      .sum  (phi_pair.sum),
      .carry(phi_pair.carry)
  );

  tqm_add_split #(
      .Width(PhaseAccW)
  ) u_phi_add (
      .a       (phi_pair_q.sum),
      .b       (phi_pair_q.carry),
      .carry_in(frac_carry_q),
      .sum     (phi_next)
  );

  always_ff @(posedge clk) begin
    step_q <= step;

    if (step) begin
      integ_q[HalfW-1:0] <= integ_low[HalfW-1:0];
      low_carry_q        <= integ_low[HalfW];
      ki_high_q          <= ki_step[FreqW-1:HalfW];
      frac_carry_q       <= integ_frac[DcoShift];
      phi_pair_q         <= phi_pair;
    end

    if (step_q) begin
      integ_q[FreqW-1:HalfW] <= integ[FreqW-1:HalfW] + ki_high_q + HalfW'(low_carry_q);
      phi_q                  <= phi_next;
    end
  end

endmodule
