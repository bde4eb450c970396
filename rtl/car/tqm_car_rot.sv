// =============================================================================
// tqm_car_rot.sv : complex rotation by a table phasor
// =============================================================================

module tqm_car_rot
  import tqm_pkg::*;
  import tqm_car_pkg::*;
#(
    parameter  bit          Backward = 1'b0,
    localparam int unsigned Digits   = (TrigW + 1) / 2,
    localparam int unsigned SumW     = DataW + TrigW + 1
) (
    input  logic                          clk,
    input  logic                          valid,
    input  cplx_t                         x,
    input  logic        [Digits-1:0][2:0] cos_digits,
    input  logic        [Digits-1:0][2:0] sin_digits,
    output logic signed [  SumW-1:0]      sum_i_q,
    output logic signed [  SumW-1:0]      sum_q_q
);

  localparam logic [SumW-1:0] RotRound = SumW'(1 << (TrigShift - 1));

  typedef logic [SumW-1:0] word_t;

  // A product in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  pair_t i_cos;
  pair_t q_sin;
  pair_t q_cos;
  pair_t i_sin;
  pair_t i_cos_q;
  pair_t q_sin_q;
  pair_t q_cos_q;
  pair_t i_sin_q;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_i_cos (
      .x     (x.i),
      .digits(cos_digits),
      .sum   (i_cos.sum),
      .carry (i_cos.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_q_sin (
      .x     (x.q),
      .digits(sin_digits),
      .sum   (q_sin.sum),
      .carry (q_sin.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_q_cos (
      .x     (x.q),
      .digits(cos_digits),
      .sum   (q_cos.sum),
      .carry (q_cos.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_i_sin (
      .x     (x.i),
      .digits(sin_digits),
      .sum   (i_sin.sum),
      .carry (i_sin.carry)
  );

  always_ff @(posedge clk) begin
    if (valid) begin
      i_cos_q <= i_cos;
      q_sin_q <= q_sin;
      q_cos_q <= q_cos;
      i_sin_q <= i_sin;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums with the rounding half
  // ---------------------------------------------------------------------------
  // A subtracted product enters as ~sum + ~carry + 2. Forward rotation is
  // x exp(-j phi) and backward rotation x exp(+j phi).
  logic  [5*SumW-1:0] sum_i_terms;
  logic  [5*SumW-1:0] sum_q_terms;
  pair_t              sum_i_pair;
  pair_t              sum_q_pair;
  word_t              sum_i;
  word_t              sum_q;

  if (Backward) begin : g_backward
    assign sum_i_terms = {
      i_cos_q.sum, i_cos_q.carry, ~q_sin_q.sum, ~q_sin_q.carry, RotRound + SumW'(2)
    };
    assign sum_q_terms = {i_sin_q.sum, i_sin_q.carry, q_cos_q.sum, q_cos_q.carry, RotRound};
  end else begin : g_forward
    assign sum_i_terms = {i_cos_q.sum, i_cos_q.carry, q_sin_q.sum, q_sin_q.carry, RotRound};
    assign sum_q_terms = {
      q_cos_q.sum, q_cos_q.carry, ~i_sin_q.sum, ~i_sin_q.carry, RotRound + SumW'(2)
    };
  end

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_sum_i_csa (
      .terms(sum_i_terms),
      .sum  (sum_i_pair.sum),
      .carry(sum_i_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_sum_i_add (
      .a       (sum_i_pair.sum),
      .b       (sum_i_pair.carry),
      .carry_in(1'b0),
      .sum     (sum_i)
  );

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_sum_q_csa (
      .terms(sum_q_terms),
      .sum  (sum_q_pair.sum),
      .carry(sum_q_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_sum_q_add (
      .a       (sum_q_pair.sum),
      .b       (sum_q_pair.carry),
      .carry_in(1'b0),
      .sum     (sum_q)
  );

  always_ff @(posedge clk) begin
    sum_i_q <= signed'(sum_i);
    sum_q_q <= signed'(sum_q);
  end

endmodule
