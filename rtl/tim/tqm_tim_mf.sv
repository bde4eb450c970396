// =============================================================================
// tqm_tim_mf.sv : folded 24-tap matched filter
// =============================================================================

module tqm_tim_mf
  import tqm_pkg::*;
(
    input  logic                              clk,
    input  cplx_t [  MfTaps-1:0]              u,          // newest first
    input  logic  [MfUnique-1:0][MfCoefW-1:0] coef,
    input  logic                              coef_load,
    output cplx_t                             f
);

  localparam int unsigned FoldW = DataW + 1;
  localparam int unsigned ProdW = FoldW + MfCoefW;  // 33
  localparam int unsigned AccW = ProdW + 3;  // 36
  localparam int unsigned FShift = MfCoefW - 1;  // 1.0 is 2^15
  localparam int unsigned Digits = (MfCoefW + 1) / 2;

  localparam logic signed [AccW-1:0] Half = AccW'(2 ** (FShift - 1));
  localparam logic signed [AccW-1:0] FMax = AccW'(2 ** (DataW - 1) - 1);
  localparam logic signed [AccW-1:0] FMin = -AccW'(2 ** (DataW - 1));

  typedef logic [AccW-1:0] acc_t;

  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Coefficient digits, static for the slot
  // ---------------------------------------------------------------------------
  digits_t coef_digits [MfUnique];
  digits_t coef_recoded[MfUnique];

  for (genvar k = 0; k < MfUnique; k++) begin : g_coef
    tqm_booth #(
        .Width(MfCoefW)
    ) u_digits (
        .value (coef[k]),
        .negate(1'b0),
        .digits(coef_recoded[k])
    );
  end

  always_ff @(posedge clk) begin
    if (coef_load) begin
      for (int k = 0; k < MfUnique; k++) begin
        coef_digits[k] <= coef_recoded[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Components
  // ---------------------------------------------------------------------------
  logic signed [DataW-1:0] f_comp[2];

  for (genvar c = 0; c < 2; c++) begin : g_comp
    logic signed [DataW-1:0] x[MfTaps];

    for (genvar k = 0; k < MfTaps; k++) begin : g_tap
      assign x[k] = (c == 0) ? u[k].i : u[k].q;
    end

    // Fold
    logic signed [FoldW-1:0] fold[MfUnique];

    always_ff @(posedge clk) begin
      for (int k = 0; k < MfUnique; k++) begin
        fold[k] <= FoldW'(x[k]) + FoldW'(x[int'(MfTaps)-1-k]);
      end
    end

    // Products, carry-save
    pair_t prod[MfUnique];
    pair_t prod_next[MfUnique];

    for (genvar k = 0; k < MfUnique; k++) begin : g_prod
      tqm_mul_cs #(
          .XW    (FoldW),
          .Digits(Digits),
          .Width (AccW)
      ) u_mul (
          .x     (fold[k]),
          .digits(coef_digits[k]),
          .sum   (prod_next[k].sum),
          .carry (prod_next[k].carry)
      );
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < MfUnique; k++) begin
        prod[k] <= prod_next[k];
      end
    end

    // Adder tree, rounding constant at the third level
    acc_t sum1[6];
    acc_t sum2[3];
    acc_t sum3[2];
    acc_t acc;
    acc_t sum1_next[6];
    acc_t sum2_next[3];
    acc_t sum3_next[2];
    acc_t acc_next;

    for (genvar k = 0; k < 6; k++) begin : g_sum1
      pair_t pair;

      tqm_csa #(
          .Width(AccW),
          .Terms(4)
      ) u_csa (
          .terms({prod[2*k], prod[2*k+1]}),
          .sum  (pair.sum),
          .carry(pair.carry)
      );

      tqm_add_split #(
          .Width(AccW)
      ) u_add (
          .a       (pair.sum),
          .b       (pair.carry),
          .carry_in(1'b0),
          .sum     (sum1_next[k])
      );
    end

    for (genvar k = 0; k < 3; k++) begin : g_sum2
      tqm_add_split #(
          .Width(AccW)
      ) u_add (
          .a       (sum1[2*k]),
          .b       (sum1[2*k+1]),
          .carry_in(1'b0),
          .sum     (sum2_next[k])
      );
    end

    tqm_add_split #(
        .Width(AccW)
    ) u_sum3_low (
        .a       (sum2[0]),
        .b       (sum2[1]),
        .carry_in(1'b0),
        .sum     (sum3_next[0])
    );

    tqm_add_split #(
        .Width(AccW)
    ) u_sum3_high (
        .a       (sum2[2]),
        .b       (Half),
        .carry_in(1'b0),
        .sum     (sum3_next[1])
    );

    tqm_add_split #(
        .Width(AccW)
    ) u_acc (
        .a       (sum3[0]),
        .b       (sum3[1]),
        .carry_in(1'b0),
        .sum     (acc_next)
    );

    always_ff @(posedge clk) begin
      sum1 <= sum1_next;
      sum2 <= sum2_next;
      sum3 <= sum3_next;
      acc  <= acc_next;
    end

    // Round and saturate
    logic signed [AccW-1:0] scaled;

    assign scaled = $signed(acc) >>> FShift;

    always_ff @(posedge clk) begin
      if (scaled > FMax) begin
        f_comp[c] <= DataW'(FMax);
      end else if (scaled < FMin) begin
        f_comp[c] <= DataW'(FMin);
      end else begin
        f_comp[c] <= DataW'(scaled);
      end
    end
  end

  assign f.i = f_comp[0];
  assign f.q = f_comp[1];

endmodule
