// =============================================================================
// tqm_tim_farrow.sv : cubic Farrow interpolator, six times scaled
// =============================================================================

module tqm_tim_farrow
  import tqm_pkg::*;
  import tqm_tim_pkg::*;
(
    input  logic            clk,
    input  mix_t  [    3:0] smp,  // oldest first
    input  logic  [MuW-1:0] mu,
    output cplx_t           z
);

  localparam int unsigned DiffW = MixW + 1;  // 14
  localparam int unsigned C3W = 16;
  localparam int unsigned C2W = 17;
  localparam int unsigned C1W = 17;
  localparam int unsigned C0W = 16;
  localparam int unsigned HW = 17;  // Horner partial sums
  localparam int unsigned ProdW = HW + MuW + 1;
  localparam int unsigned Digits = (MuW + 2) / 2;  // unsigned phase

  localparam logic signed [HW-1:0] ZMax = HW'(2 ** (DataW - 1) - 1);
  localparam logic signed [HW-1:0] ZMin = -HW'(2 ** (DataW - 1));

  typedef logic [ProdW-1:0] prod_t;

  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    prod_t sum;
    prod_t carry;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Phase pipeline
  // ---------------------------------------------------------------------------
  // The phase is recoded into digits on its way to each product.
  logic [MuW-1:0] mu_s1, mu_s2, mu_s3, mu_s4, mu_s5, mu_s6;
  digits_t digits_s3, digits_s5, digits_s7;
  digits_t digits_s2, digits_s4, digits_s6;

  tqm_booth #(
      .Width(MuW + 1)
  ) u_digits_s2 (
      .value ({1'b0, mu_s2}),
      .negate(1'b0),
      .digits(digits_s2)
  );

  tqm_booth #(
      .Width(MuW + 1)
  ) u_digits_s4 (
      .value ({1'b0, mu_s4}),
      .negate(1'b0),
      .digits(digits_s4)
  );

  tqm_booth #(
      .Width(MuW + 1)
  ) u_digits_s6 (
      .value ({1'b0, mu_s6}),
      .negate(1'b0),
      .digits(digits_s6)
  );

  always_ff @(posedge clk) begin
    mu_s1     <= mu;
    mu_s2     <= mu_s1;
    mu_s3     <= mu_s2;
    mu_s4     <= mu_s3;
    mu_s5     <= mu_s4;
    mu_s6     <= mu_s5;
    digits_s3 <= digits_s2;
    digits_s5 <= digits_s4;
    digits_s7 <= digits_s6;
  end

  // ---------------------------------------------------------------------------
  // Components, I then Q
  // ---------------------------------------------------------------------------
  logic signed [DataW-1:0] z_comp[2];

  for (genvar c = 0; c < 2; c++) begin : g_comp
    logic signed [MixW-1:0] x[4];

    for (genvar k = 0; k < 4; k++) begin : g_tap
      assign x[k] = (c == 0) ? smp[k].i : smp[k].q;
    end

    // Sums of samples
    logic signed [DiffW-1:0] s1_a, s1_b, s1_s, s1_g, s1_h;
    logic signed [MixW-1:0] s1_x1;

    always_ff @(posedge clk) begin
      s1_a  <= DiffW'(x[3]) - DiffW'(x[0]);
      s1_b  <= DiffW'(x[1]) - DiffW'(x[2]);
      s1_s  <= DiffW'(x[0]) + DiffW'(x[2]);
      s1_g  <= DiffW'(x[2]) - DiffW'(x[0]);
      s1_h  <= DiffW'(x[2]) - DiffW'(x[3]);
      s1_x1 <= x[1];
    end

    logic signed [DiffW:0] s2_p, s2_r;
    logic signed [DiffW+1:0] s2_k, s2_l;
    logic signed [DiffW-1:0] s2_b;
    logic signed [ MixW-1:0] s2_x1;

    always_ff @(posedge clk) begin
      s2_p  <= (DiffW + 1)'(s1_a) + (DiffW + 1)'(s1_b);
      s2_r  <= (DiffW + 1)'(s1_s) - ((DiffW + 1)'(s1_x1) <<< 1);
      s2_k  <= ((DiffW + 2)'(s1_g) <<< 1) + (DiffW + 2)'(s1_h);
      s2_l  <= ((DiffW + 2)'(s1_b) <<< 1) + (DiffW + 2)'(s1_b);
      s2_b  <= s1_b;
      s2_x1 <= s1_x1;
    end

    // Coefficients
    logic signed [C3W-1:0] s3_c3;
    logic signed [C2W-1:0] s3_c2;
    logic signed [C1W-1:0] s3_c1;
    logic signed [C0W-1:0] s3_c0;

    always_ff @(posedge clk) begin
      s3_c3 <= C3W'(s2_p) + (C3W'(s2_b) <<< 1);
      s3_c2 <= (C2W'(s2_r) <<< 1) + C2W'(s2_r);
      s3_c1 <= C1W'(s2_k) - C1W'(s2_l);
      s3_c0 <= (C0W'(s2_x1) <<< 2) + (C0W'(s2_x1) <<< 1);
    end

    // Horner, c3 mu + c2
    pair_t                 s4_prod;
    pair_t                 s4_m;
    logic signed [C2W-1:0] s4_c2;
    logic signed [C1W-1:0] s4_c1;
    logic signed [C0W-1:0] s4_c0;

    tqm_mul_cs #(
        .XW    (HW),
        .Digits(Digits),
        .Width (ProdW)
    ) u_s4_mul (
        .x     (HW'(s3_c3)),
        .digits(digits_s3),
        .sum   (s4_prod.sum),
        .carry (s4_prod.carry)
    );

    always_ff @(posedge clk) begin
      s4_m  <= s4_prod;
      s4_c2 <= s3_c2;
      s4_c1 <= s3_c1;
      s4_c0 <= s3_c0;
    end

    logic signed [ HW-1:0] s5_h;
    logic signed [C1W-1:0] s5_c1;
    logic signed [C0W-1:0] s5_c0;
    pair_t                 s5_pair;
    prod_t                 s5_total;

    // Product scaled back by the phase, plus a term. The term is added above
    // the bits that the shift drops, which gives the same result as adding it
    // after the shift.
    tqm_csa #(
        .Width(ProdW),
        .Terms(3)
    ) u_s5_csa (
        .terms({s4_m, ProdW'(s4_c2) << MuW}),
        .sum  (s5_pair.sum),
        .carry(s5_pair.carry)
    );

    tqm_add_split #(
        .Width(ProdW)
    ) u_s5_add (
        .a       (s5_pair.sum),
        .b       (s5_pair.carry),
        .carry_in(1'b0),
        .sum     (s5_total)
    );

    always_ff @(posedge clk) begin
      s5_h  <= HW'(s5_total >> MuW);
      s5_c1 <= s4_c1;
      s5_c0 <= s4_c0;
    end

    // Horner, h2 mu + c1
    pair_t                 s6_prod;
    pair_t                 s6_m;
    logic signed [C1W-1:0] s6_c1;
    logic signed [C0W-1:0] s6_c0;

    tqm_mul_cs #(
        .XW    (HW),
        .Digits(Digits),
        .Width (ProdW)
    ) u_s6_mul (
        .x     (s5_h),
        .digits(digits_s5),
        .sum   (s6_prod.sum),
        .carry (s6_prod.carry)
    );

    always_ff @(posedge clk) begin
      s6_m  <= s6_prod;
      s6_c1 <= s5_c1;
      s6_c0 <= s5_c0;
    end

    logic signed [ HW-1:0] s7_h;
    logic signed [C0W-1:0] s7_c0;
    pair_t                 s7_pair;
    prod_t                 s7_total;

    tqm_csa #(
        .Width(ProdW),
        .Terms(3)
    ) u_s7_csa (
        .terms({s6_m, ProdW'(s6_c1) << MuW}),
        .sum  (s7_pair.sum),
        .carry(s7_pair.carry)
    );

    tqm_add_split #(
        .Width(ProdW)
    ) u_s7_add (
        .a       (s7_pair.sum),
        .b       (s7_pair.carry),
        .carry_in(1'b0),
        .sum     (s7_total)
    );

    always_ff @(posedge clk) begin
      s7_h  <= HW'(s7_total >> MuW);
      s7_c0 <= s6_c0;
    end

    // Horner, h1 mu + c0
    pair_t                 s8_prod;
    pair_t                 s8_m;
    logic signed [C0W-1:0] s8_c0;

    tqm_mul_cs #(
        .XW    (HW),
        .Digits(Digits),
        .Width (ProdW)
    ) u_s8_mul (
        .x     (s7_h),
        .digits(digits_s7),
        .sum   (s8_prod.sum),
        .carry (s8_prod.carry)
    );

    always_ff @(posedge clk) begin
      s8_m  <= s8_prod;
      s8_c0 <= s7_c0;
    end

    // Sum and saturation
    logic signed [HW-1:0] s9_sum;
    pair_t                s9_pair;
    prod_t                s9_total;

    tqm_csa #(
        .Width(ProdW),
        .Terms(3)
    ) u_s9_csa (
        .terms({s8_m, ProdW'(HW'(s8_c0)) << MuW}),
        .sum  (s9_pair.sum),
        .carry(s9_pair.carry)
    );

    tqm_add_split #(
        .Width(ProdW)
    ) u_s9_add (
        .a       (s9_pair.sum),
        .b       (s9_pair.carry),
        .carry_in(1'b0),
        .sum     (s9_total)
    );

    assign s9_sum = HW'(s9_total >> MuW);

    always_ff @(posedge clk) begin
      if (s9_sum > ZMax) begin
        z_comp[c] <= DataW'(ZMax);
      end else if (s9_sum < ZMin) begin
        z_comp[c] <= DataW'(ZMin);
      end else begin
        z_comp[c] <= DataW'(s9_sum);
      end
    end
  end

  assign z.i = z_comp[0];
  assign z.q = z_comp[1];

endmodule
