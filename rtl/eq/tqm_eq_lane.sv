// =============================================================================
// tqm_eq_lane.sv : one complex multiply-accumulate lane
// =============================================================================

module tqm_eq_lane
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input  logic      clk,
    input  cplx_t     a,
    input  cplx_t     b,
    input  logic      conj,    // a conj(b)
    input  logic      square,  // mag2(a) on I, mag2(b) on Q
    output lane_res_t res
);

  localparam int unsigned Digits = (DataW + 1) / 2;

  typedef logic [LaneW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  cplx_t a_q;
  cplx_t b_q;
  logic  conj_q;
  logic  square_q;

  always_ff @(posedge clk) begin
    a_q      <= a;
    b_q      <= b;
    conj_q   <= conj;
    square_q <= square;
  end

  // ---------------------------------------------------------------------------
  // Multiply stage, subtracted products complemented
  // ---------------------------------------------------------------------------
  // The mode flops drive every digit select, so the operands are recoded
  // first and the digits picked after, to keep the recoders off that fan-out.
  digits_t ai_digits;
  digits_t aq_digits;
  digits_t bi_digits;
  digits_t bq_digits;

  tqm_booth #(
      .Width(DataW)
  ) u_ai_digits (
      .value (a_q.i),
      .negate(1'b0),
      .digits(ai_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_aq_digits (
      .value (a_q.q),
      .negate(1'b0),
      .digits(aq_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_bi_digits (
      .value (b_q.i),
      .negate(1'b0),
      .digits(bi_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_bq_digits (
      .value (b_q.q),
      .negate(1'b0),
      .digits(bq_digits)
  );

  logic signed [DataW-1:0] m2_left;
  logic signed [DataW-1:0] m3_left;
  digits_t                 m0_digits;
  digits_t                 m1_digits;
  digits_t                 m2_digits;
  digits_t                 m3_digits;
  csa_t                    m0;
  csa_t                    m1;
  csa_t                    m2;
  csa_t                    m3;
  word_t                   m1_invert;
  word_t                   m2_invert;

  assign m2_left   = square_q ? b_q.i : a_q.i;
  assign m3_left   = square_q ? b_q.q : a_q.q;
  assign m0_digits = square_q ? ai_digits : bi_digits;
  assign m1_digits = square_q ? aq_digits : bq_digits;
  assign m2_digits = square_q ? bi_digits : bq_digits;
  assign m3_digits = square_q ? bq_digits : bi_digits;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m0 (
      .x     (a_q.i),
      .digits(m0_digits),
      .sum   (m0.sum),
      .carry (m0.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m1 (
      .x     (a_q.q),
      .digits(m1_digits),
      .sum   (m1.sum),
      .carry (m1.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m2 (
      .x     (m2_left),
      .digits(m2_digits),
      .sum   (m2.sum),
      .carry (m2.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m3 (
      .x     (m3_left),
      .digits(m3_digits),
      .sum   (m3.sum),
      .carry (m3.carry)
  );

  assign m1_invert = {LaneW{!(conj_q | square_q)}};
  assign m2_invert = {LaneW{conj_q}};

  csa_t m0_q;
  csa_t m1_q;
  csa_t m2_q;
  csa_t m3_q;
  logic sum_re_q;
  logic diff_im_q;

  always_ff @(posedge clk) begin
    m0_q      <= m0;
    m1_q      <= '{sum: m1.sum ^ m1_invert, carry: m1.carry ^ m1_invert};
    m2_q      <= '{sum: m2.sum ^ m2_invert, carry: m2.carry ^ m2_invert};
    m3_q      <= m3;
    sum_re_q  <= conj_q | square_q;
    diff_im_q <= conj_q;
  end

  // ---------------------------------------------------------------------------
  // Add stage
  // ---------------------------------------------------------------------------
  // A complemented product takes 2 to negate it, one for each half of its pair
  csa_t  re_pair;
  csa_t  im_pair;
  word_t re_sum;
  word_t im_sum;

  tqm_csa #(
      .Width(LaneW),
      .Terms(5)
  ) u_re_csa (
      .terms({m0_q, m1_q, LaneW'({!sum_re_q, 1'b0})}),
      .sum  (re_pair.sum),
      .carry(re_pair.carry)
  );

  tqm_csa #(
      .Width(LaneW),
      .Terms(5)
  ) u_im_csa (
      .terms({m3_q, m2_q, LaneW'({diff_im_q, 1'b0})}),
      .sum  (im_pair.sum),
      .carry(im_pair.carry)
  );

  tqm_add_split #(
      .Width(LaneW)
  ) u_re_add (
      .a       (re_pair.sum),
      .b       (re_pair.carry),
      .carry_in(1'b0),
      .sum     (re_sum)
  );

  tqm_add_split #(
      .Width(LaneW)
  ) u_im_add (
      .a       (im_pair.sum),
      .b       (im_pair.carry),
      .carry_in(1'b0),
      .sum     (im_sum)
  );

  always_ff @(posedge clk) begin
    res.i <= re_sum;
    res.q <= im_sum;
  end

endmodule
