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
  // Each product takes its own multiplier and multiplicand, selected by the
  // mode ahead of the flops. A mode flop that picked them after the flops
  // drove every digit select of the lane and missed the clock on its fan-out.
  logic signed [DataW-1:0] x_d       [4];
  logic signed [DataW-1:0] y_d       [4];
  logic signed [DataW-1:0] x_q       [4];
  logic signed [DataW-1:0] y_q       [4];
  logic                    conj_q;
  logic                    invert1_q;

  always_comb begin
    x_d[0] = a.i;
    x_d[1] = a.q;
    x_d[2] = square ? b.i : a.i;
    x_d[3] = square ? b.q : a.q;
    y_d[0] = square ? a.i : b.i;
    y_d[1] = square ? a.q : b.q;
    y_d[2] = square ? b.i : b.q;
    y_d[3] = square ? b.q : b.i;
  end

  always_ff @(posedge clk) begin
    x_q       <= x_d;
    y_q       <= y_d;
    conj_q    <= conj;
    invert1_q <= !(conj | square);
  end

  // ---------------------------------------------------------------------------
  // Multiply stage, subtracted products complemented
  // ---------------------------------------------------------------------------
  digits_t digits[4];

  for (genvar k = 0; k < 4; k++) begin : g_digits
    tqm_booth #(
        .Width(DataW)
    ) u_digits (
        .value (y_q[k]),
        .negate(1'b0),
        .digits(digits[k])
    );
  end

  csa_t  m0;
  csa_t  m1;
  csa_t  m2;
  csa_t  m3;
  word_t m1_invert;
  word_t m2_invert;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m0 (
      .x     (x_q[0]),
      .digits(digits[0]),
      .sum   (m0.sum),
      .carry (m0.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m1 (
      .x     (x_q[1]),
      .digits(digits[1]),
      .sum   (m1.sum),
      .carry (m1.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m2 (
      .x     (x_q[2]),
      .digits(digits[2]),
      .sum   (m2.sum),
      .carry (m2.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (LaneW)
  ) u_m3 (
      .x     (x_q[3]),
      .digits(digits[3]),
      .sum   (m3.sum),
      .carry (m3.carry)
  );

  assign m1_invert = {LaneW{invert1_q}};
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
    sum_re_q  <= !invert1_q;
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
