// =============================================================================
// tqm_car_pd.sv : carrier phase detector
// =============================================================================

module tqm_car_pd
  import tqm_pkg::*;
  import tqm_car_pkg::*;
#(
    localparam int unsigned Digits = (DataW + 1) / 2
) (
    input  logic                          clk,
    input  logic                          y_valid,
    input  cplx_t                         y,
    input  logic        [Digits-1:0][2:0] y_i_digits,
    input  logic        [Digits-1:0][2:0] y_q_digits,
    input  logic                          dec_valid,
    input  dec_t                          dec,
    input  car_mode_e                     mode,
    input  qam_e                          qam,
    output logic signed [   PdW-1:0]      pd_q
);

  localparam int unsigned DdProdW = DataW + DecW;
  localparam int unsigned DdW = DdProdW + 1;
  localparam int unsigned FdW = DataW + 2;
  localparam int unsigned FdProdW = FdW + FdGainW + 1;
  localparam int unsigned Mag2W = 2 * DataW;

  localparam logic signed [DdW-1:0] DdRound = DdW'(1 << (PdDdShift - 1));
  localparam logic signed [FdProdW-1:0] FdRound = FdProdW'(1 << (PdFdShift - 1));

  localparam int unsigned SquareW = Mag2W + 1;
  localparam int unsigned GainDigits = FdGainW / 2 + 1;
  localparam int unsigned DecDigits = (DecW + 1) / 2;

  typedef logic [SquareW-1:0] word_t;
  typedef logic [DdW-1:0] dd_word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  typedef struct packed {
    dd_word_t sum;
    dd_word_t carry;
  } dd_pair_t;

  // ---------------------------------------------------------------------------
  // Radius and sign terms, from y alone
  // ---------------------------------------------------------------------------
  pair_t yii;
  pair_t yqq;
  pair_t yii_q;
  pair_t yqq_q;
  pair_t mag2_pair;
  word_t mag2;
  logic [Mag2W:0] mag2_q;
  logic signed [FdW-1:0] fd1_q;
  logic signed [FdW-1:0] fd2_q;
  cplx_t y1_q;
  cplx_t y2_q;

  // Squares in carry-save form, from the digits registered beside y

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SquareW)
  ) u_yii (
      .x     (y.i),
      .digits(y_i_digits),
      .sum   (yii.sum),
      .carry (yii.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SquareW)
  ) u_yqq (
      .x     (y.q),
      .digits(y_q_digits),
      .sum   (yqq.sum),
      .carry (yqq.carry)
  );

  // Both squares are below 2^30, so the sum modulo 2^33 is exact
  tqm_csa #(
      .Width(SquareW),
      .Terms(4)
  ) u_mag2_csa (
      .terms({yii_q.sum, yii_q.carry, yqq_q.sum, yqq_q.carry}),
      .sum  (mag2_pair.sum),
      .carry(mag2_pair.carry)
  );

  tqm_add_split #(
      .Width(SquareW)
  ) u_mag2_add (
      .a       (mag2_pair.sum),
      .b       (mag2_pair.carry),
      .carry_in(1'b0),
      .sum     (mag2)
  );

  always_ff @(posedge clk) begin
    if (y_valid) begin
      yii_q <= yii;
      yqq_q <= yqq;
      fd1_q <= (y.i < 0 ? -FdW'(y.q) : FdW'(y.q)) - (y.q < 0 ? -FdW'(y.i) : FdW'(y.i));
      y1_q  <= y;
    end
    mag2_q <= mag2[Mag2W:0];
    fd2_q  <= fd1_q;
    y2_q   <= y1_q;
  end

  // ---------------------------------------------------------------------------
  // Detector products
  // ---------------------------------------------------------------------------
  logic     [ DecDigits-1:0][2:0] dec_i_digits;
  logic     [ DecDigits-1:0][2:0] dec_q_neg_digits;
  dd_pair_t                       dd_pair;
  dd_pair_t                       dd_pair_q;
  logic     [GainDigits-1:0][2:0] gain_digits;
  pair_t                          fd_prod;
  pair_t                          fd_prod_q;
  logic                           outer_q;

  // Decision-directed term y.q a.i - y.i a.q with its rounding half, in
  // carry-save form
  tqm_booth #(
      .Width(DecW)
  ) u_dec_i_digits (
      .value (dec.i),
      .negate(1'b0),
      .digits(dec_i_digits)
  );

  tqm_booth #(
      .Width(DecW)
  ) u_dec_q_neg_digits (
      .value (dec.q),
      .negate(1'b1),
      .digits(dec_q_neg_digits)
  );

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (DecDigits),
      .Width   (DdW),
      .Products(2)
  ) u_dd (
      .x     ({y2_q.q, y2_q.i}),
      .digits({dec_i_digits, dec_q_neg_digits}),
      .addend(DdRound),
      .sum   (dd_pair.sum),
      .carry (dd_pair.carry)
  );

  // Gain product in carry-save form
  tqm_booth #(
      .Width(FdGainW + 1)
  ) u_gain_digits (
      .value ({1'b0, fd_gain(qam)}),
      .negate(1'b0),
      .digits(gain_digits)
  );

  tqm_mul_cs #(
      .XW    (FdW),
      .Digits(GainDigits),
      .Width (SquareW)
  ) u_fd_prod (
      .x     (fd2_q),
      .digits(gain_digits),
      .sum   (fd_prod.sum),
      .carry (fd_prod.carry)
  );

  // The radius test and the final add of the gain product are done at the
  // scaling stage, to keep them off the multiplier path. Inside the radius the
  // product counts as zero and its rounding half alone shifts to zero, so the
  // test selects the scaled result instead of gating the adder inputs, which
  // keeps the fanout of outer_q off the adder path.
  always_ff @(posedge clk) begin
    if (dec_valid) begin
      dd_pair_q <= dd_pair;
      fd_prod_q <= fd_prod;
      outer_q   <= mag2_q > ((Mag2W + 1)'(fd_radius(qam)) << (2 * GridShift));
    end
  end

  // ---------------------------------------------------------------------------
  // Mode selection and scaling
  // ---------------------------------------------------------------------------
  function automatic logic signed [PdW-1:0] sat_pd(input logic signed [FdProdW-1:0] value);
    if (value > FdProdW'((1 << (PdW - 1)) - 1)) return {1'b0, {(PdW - 1) {1'b1}}};
    if (value < -FdProdW'(1 << (PdW - 1))) return {1'b1, {(PdW - 1) {1'b0}}};
    return PdW'(value);
  endfunction

  logic signed [DdW-1:0] dd;
  logic signed [FdProdW-1:0] fd;
  logic [3*SquareW-1:0] fd_terms;
  pair_t fd_pair;
  logic [DdW-1:0] dd_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t fd_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dd       = signed'(dd_sum);
  assign fd_terms = {fd_prod_q, word_t'(FdRound)};
  assign fd       = fd_sum[FdProdW-1:0];

  tqm_add_split #(
      .Width(DdW)
  ) u_dd_add (
      .a       (dd_pair_q.sum),
      .b       (dd_pair_q.carry),
      .carry_in(1'b0),
      .sum     (dd_sum)
  );

  tqm_csa #(
      .Width(SquareW),
      .Terms(3)
  ) u_fd_csa (
      .terms(fd_terms),
      .sum  (fd_pair.sum),
      .carry(fd_pair.carry)
  );

  tqm_add_split #(
      .Width(SquareW)
  ) u_fd_add (
      .a       (fd_pair.sum),
      .b       (fd_pair.carry),
      .carry_in(1'b0),
      .sum     (fd_sum)
  );
  always_ff @(posedge clk) begin
    case (mode)
      CAR_DD:  pd_q <= sat_pd(FdProdW'(dd >>> PdDdShift));
      CAR_FD:  pd_q <= outer_q ? sat_pd(fd >>> PdFdShift) : '0;
      default: pd_q <= '0;
    endcase
  end

endmodule
