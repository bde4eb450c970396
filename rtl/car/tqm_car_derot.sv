// =============================================================================
// tqm_car_derot.sv : fine derotator and error rotator
// =============================================================================

module tqm_car_derot
  import tqm_pkg::*;
  import tqm_car_pkg::*;
#(
    localparam int unsigned YDigits = (DataW + 1) / 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       phi_valid,
    input  logic  [PhaseAccW-1:0]      phi,
    input  logic                       eq_valid,
    input  cplx_t                      z,
    input  logic                       err_valid,
    input  cplx_t                      err,
    output cplx_t                      y_q,
    output logic  [  YDigits-1:0][2:0] y_i_digits_q,
    output logic  [  YDigits-1:0][2:0] y_q_digits_q,
    output cplx_t                      err_ffe_q
);

  localparam int unsigned ProdW = DataW + TrigW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RotW = SumW - TrigShift;
  localparam int unsigned YW = RotW + 1;

  localparam logic [PhaseAccW-1:0] IdxRound = PhaseAccW'(1 << (PhaseAccW - PhaseIdxW - 1));

  // Error rotation starts TSlc - TEqOut cycles after the derotation. The
  // table digits of the next slot land after four cycles, so they are copied
  // once on the way.
  localparam int unsigned TrigHold = 2;

  function automatic logic signed [DataW-1:0] sat_data(input logic signed [YW-1:0] value);
    if (value > YW'((1 << (DataW - 1)) - 1)) return {1'b0, {(DataW - 1) {1'b1}}};
    if (value < -YW'(1 << (DataW - 1))) return {1'b1, {(DataW - 1) {1'b0}}};
    return DataW'(value);
  endfunction

  localparam int unsigned Digits = (TrigW + 1) / 2;

  typedef logic [Digits-1:0][2:0] digits_t;

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  logic        [PhaseIdxW-1:0] index_q;
  logic signed [    TrigW-1:0] cos_q;
  logic signed [    TrigW-1:0] sin_q;
  digits_t                     cos_digits;
  digits_t                     sin_digits;
  digits_t                     cos_digits_q;
  digits_t                     sin_digits_q;
  digits_t                     err_cos_digits_q;
  digits_t                     err_sin_digits_q;
  logic        [ TrigHold-1:0] eq_valid_q;

  always_ff @(posedge clk) begin
    if (phi_valid) index_q <= PhaseIdxW'((phi + IdxRound) >> (PhaseAccW - PhaseIdxW));
  end

  tqm_sincos #(
      .ReadStage(1'b1)
  ) u_sincos (
      .clk  (clk),
      .index(index_q),
      .cos_q(cos_q),
      .sin_q(sin_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) eq_valid_q <= '0;
    else eq_valid_q <= {eq_valid_q[TrigHold-2:0], eq_valid};
  end

  // Table digits, recoded one cycle ahead of the products
  tqm_booth #(
      .Width(TrigW)
  ) u_cos_digits (
      .value (cos_q),
      .negate(1'b0),
      .digits(cos_digits)
  );

  tqm_booth #(
      .Width(TrigW)
  ) u_sin_digits (
      .value (sin_q),
      .negate(1'b0),
      .digits(sin_digits)
  );

  always_ff @(posedge clk) begin
    cos_digits_q <= cos_digits;
    sin_digits_q <= sin_digits;
  end

  always_ff @(posedge clk) begin
    if (eq_valid_q[TrigHold-1]) begin
      err_cos_digits_q <= cos_digits_q;
      err_sin_digits_q <= sin_digits_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Derotation, y = sat(rnd(z' exp(-j 2 pi phi)))
  // ---------------------------------------------------------------------------
  logic signed [   SumW-1:0]      zsum_i_q;
  logic signed [   SumW-1:0]      zsum_q_q;
  logic signed [     YW-1:0]      ysum_i_q;
  logic signed [     YW-1:0]      ysum_q_q;
  cplx_t                          y_next;
  logic        [YDigits-1:0][2:0] y_i_digits;
  logic        [YDigits-1:0][2:0] y_q_digits;

  tqm_car_rot #(
      .Backward(1'b0)
  ) u_derotate (
      .clk       (clk),
      .valid     (1'b1),
      .x         (z),
      .cos_digits(cos_digits_q),
      .sin_digits(sin_digits_q),
      .sum_i_q   (zsum_i_q),
      .sum_q_q   (zsum_q_q)
  );

  // y is recoded as it is limited, so that the phase detector's squares start
  // from registered digits
  assign y_next.i = sat_data(ysum_i_q);
  assign y_next.q = sat_data(ysum_q_q);

  tqm_booth #(
      .Width(DataW)
  ) u_y_i_digits (
      .value (y_next.i),
      .negate(1'b0),
      .digits(y_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_y_q_digits (
      .value (y_next.q),
      .negate(1'b0),
      .digits(y_q_digits)
  );

  // The rounded sums are registered on their own, so that y stays at TY
  always_ff @(posedge clk) begin
    ysum_i_q     <= YW'(zsum_i_q >>> TrigShift);
    ysum_q_q     <= YW'(zsum_q_q >>> TrigShift);

    y_q          <= y_next;
    y_i_digits_q <= y_i_digits;
    y_q_digits_q <= y_q_digits;
  end

  // ---------------------------------------------------------------------------
  // Error rotation, e exp(+j 2 pi phi)
  // ---------------------------------------------------------------------------
  logic signed [SumW-1:0] esum_i_q;
  logic signed [SumW-1:0] esum_q_q;
  cplx_t                  err_ffe1_q;

  tqm_car_rot #(
      .Backward(1'b1)
  ) u_rotate_error (
      .clk       (clk),
      .valid     (err_valid),
      .x         (err),
      .cos_digits(err_cos_digits_q),
      .sin_digits(err_sin_digits_q),
      .sum_i_q   (esum_i_q),
      .sum_q_q   (esum_q_q)
  );

  always_ff @(posedge clk) begin
    err_ffe1_q.i <= sat_data(YW'(esum_i_q >>> TrigShift));
    err_ffe1_q.q <= sat_data(YW'(esum_q_q >>> TrigShift));
    err_ffe_q    <= err_ffe1_q;
  end

endmodule
