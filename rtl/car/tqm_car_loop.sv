// =============================================================================
// tqm_car_loop.sv : carrier loop filter and DCO
// =============================================================================

module tqm_car_loop
  import tqm_pkg::*;
  import tqm_car_pkg::*;
(
    input  logic                          clk,
    input  logic signed   [      PdW-1:0] pd,
    input  cfg_car_gain_t                 gain,
    input  logic                          step,
    input  logic                          hold,
    input  logic signed   [    FreqW-1:0] integ,
    input  logic          [PhaseAccW-1:0] phi,
    output logic signed   [    FreqW-1:0] integ_q,
    output logic          [PhaseAccW-1:0] phi_q,
    output logic signed   [    FreqW-1:0] integ_term_q
);

  localparam int unsigned ProdW = PdW + MantW + 1;
  localparam int unsigned ScaledW = ProdW + GainBase + 1;

  localparam int unsigned Digits = MantW / 2 + 1;
  localparam int unsigned LowW = ScaledW / 2;

  typedef logic [ScaledW-1:0] word_t;

  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } digit_t;

  typedef digit_t [Digits-1:0] digits_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic logic signed [ScaledW-1:0] round_const(input logic [ShiftW-1:0] shift);
    return shift == '0 ? '0 : ScaledW'(64'd1 << (shift - ShiftW'(1)));
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  // Radix-4 digits of an unsigned mantissa, one digit above its top bit
  function automatic digits_t recode(input logic [MantW-1:0] value);
    logic [2*Digits:0] bits;
    logic [       2:0] window;
    recode = '0;
    bits   = {{(2 * Digits - MantW) {1'b0}}, value, 1'b0};
    for (int d = 0; d < Digits; d++) begin
      window        = bits[2*d+:3];
      recode[d].neg = window[2];
      recode[d].one = window[1] ^ window[0];
      recode[d].two = (window == 3'b100) || (window == 3'b011);
    end
  endfunction

  function automatic pair_t compress(input pair_t in, input word_t term);
    compress.sum   = in.sum ^ in.carry ^ term;
    compress.carry = ((in.sum & in.carry) | (in.sum & term) | (in.carry & term)) << 1;
  endfunction

  // Rows of pd times the mantissa, already scaled by 2^8, as a carry-save pair
  function automatic pair_t product(input logic signed [PdW-1:0] x, input digits_t multiplier);
    word_t row;
    word_t negs;
    pair_t pair;
    negs = '0;
    pair = '0;
    for (int d = 0; d < Digits; d++) begin
      if (multiplier[d].one) row = ScaledW'(x);
      else if (multiplier[d].two) row = ScaledW'(x) << 1;
      else row = '0;
      if (multiplier[d].neg) row = ~row;
      negs[2*d] = multiplier[d].neg;
      pair = compress(pair, row << (2 * d + GainBase));
    end
    return compress(pair, negs << GainBase);
  endfunction

  // Ripple carries of the synthesized adders are too slow over the full
  // width, so the upper half is added for both carries and then selected by
  // gates, because synthesis would otherwise merge the two upper adders.
  function automatic word_t add_split(input word_t a, input word_t b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [          LowW:0] low;
    logic [ScaledW-LowW-1:0] high;
    logic [ScaledW-LowW-1:0] select;
    logic [ScaledW-LowW-1:0] high_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    low        = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]};
    high       = a[ScaledW-1:LowW] + b[ScaledW-1:LowW];
    high_carry = a[ScaledW-1:LowW] + b[ScaledW-1:LowW] + 1'b1;
    select     = {(ScaledW - LowW) {low[LowW]}};
    return {(select & high_carry) | (~select & high), low[LowW-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Gain products, 2^8 mant pd
  // ---------------------------------------------------------------------------
  pair_t kp_prod_q;
  pair_t ki_prod_q;

  always_ff @(posedge clk) begin
    kp_prod_q <= product(pd, recode(gain.kp_mant));
    ki_prod_q <= product(pd, recode(gain.ki_mant));
  end

  // ---------------------------------------------------------------------------
  // Rounding shifts
  // ---------------------------------------------------------------------------
  logic signed [  ScaledW-1:0] kp_sum_q;
  logic signed [  ScaledW-1:0] ki_sum_q;
  logic        [PhaseAccW-1:0] kp_term_q;
  logic signed [    FreqW-1:0] ki_term_q;
  logic        [   ShiftW-1:0] kp_shift_q;
  logic        [   ShiftW-1:0] ki_shift_q;
  pair_t                       kp_pair;
  pair_t                       ki_pair;

  assign kp_pair = compress(kp_prod_q, round_const(gain.kp_shift));
  assign ki_pair = compress(ki_prod_q, round_const(gain.ki_shift));

  always_ff @(posedge clk) begin
    kp_sum_q   <= add_split(kp_pair.sum, kp_pair.carry);
    ki_sum_q   <= add_split(ki_pair.sum, ki_pair.carry);
    kp_shift_q <= gain.kp_shift;
    ki_shift_q <= gain.ki_shift;

    kp_term_q  <= PhaseAccW'(kp_sum_q >>> kp_shift_q);
    ki_term_q  <= FreqW'(ki_sum_q >>> ki_shift_q);
  end

  assign integ_term_q = ki_term_q;

  // ---------------------------------------------------------------------------
  // Integrator and DCO phase
  // ---------------------------------------------------------------------------
  logic [PhaseAccW-1:0] prop_q;

  // The integrator is read by the DCO and by the context write, so it moves
  // once per slot.
  always_ff @(posedge clk) begin
    if (step) integ_q <= hold ? integ : integ + ki_term_q;
    prop_q <= hold ? '0 : kp_term_q;
    phi_q  <= phi + PhaseAccW'(integ_q >>> DcoShift) + prop_q;
  end

endmodule
