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
    input  cplx_t                      ffe,
    input  cplx_t                      dfe,
    input  logic                       err_valid,
    input  cplx_t                      err,
    output cplx_t                      y_q,
    output logic  [  YDigits-1:0][2:0] y_i_digits_q,
    output logic  [  YDigits-1:0][2:0] y_q_digits_q,
    output cplx_t                      err_ffe_q,
    output cplx_t                      err_dfe_q
);

  localparam int unsigned ProdW = DataW + TrigW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RotW = SumW - TrigShift;
  localparam int unsigned YW = RotW + 1;

  localparam logic [PhaseAccW-1:0] IdxRound = PhaseAccW'(1 << (PhaseAccW - PhaseIdxW - 1));
  localparam logic signed [SumW-1:0] RotRound = SumW'(1 << (TrigShift - 1));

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

  typedef logic [SumW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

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
  // Derotation, y = sat(rnd(z exp(-j 2 pi phi)) + d)
  // ---------------------------------------------------------------------------
  pair_t                          zic_q;
  pair_t                          zqs_q;
  pair_t                          zqc_q;
  pair_t                          zis_q;
  cplx_t                          dfe1_q;
  cplx_t                          dfe2_q;
  logic signed [   SumW-1:0]      zsum_i_q;
  logic signed [   SumW-1:0]      zsum_q_q;
  logic signed [     YW-1:0]      ysum_i_q;
  logic signed [     YW-1:0]      ysum_q_q;
  pair_t                          zic;
  pair_t                          zqs;
  pair_t                          zqc;
  pair_t                          zis;
  logic        [ 5*SumW-1:0]      zsum_i_terms;
  logic        [ 5*SumW-1:0]      zsum_q_terms;
  pair_t                          zsum_i_pair;
  pair_t                          zsum_q_pair;
  word_t                          zsum_i;
  word_t                          zsum_q;
  cplx_t                          y_next;
  logic        [YDigits-1:0][2:0] y_i_digits;
  logic        [YDigits-1:0][2:0] y_q_digits;

  // Products in carry-save form
  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_zic (
      .x     (ffe.i),
      .digits(cos_digits_q),
      .sum   (zic.sum),
      .carry (zic.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_zqs (
      .x     (ffe.q),
      .digits(sin_digits_q),
      .sum   (zqs.sum),
      .carry (zqs.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_zqc (
      .x     (ffe.q),
      .digits(cos_digits_q),
      .sum   (zqc.sum),
      .carry (zqc.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_zis (
      .x     (ffe.i),
      .digits(sin_digits_q),
      .sum   (zis.sum),
      .carry (zis.carry)
  );

  // first + second + bias, or first - second + bias
  assign zsum_i_terms = {zic_q.sum, zic_q.carry, zqs_q.sum, zqs_q.carry, RotRound};

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_zsum_i_csa (
      .terms(zsum_i_terms),
      .sum  (zsum_i_pair.sum),
      .carry(zsum_i_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_zsum_i_add (
      .a       (zsum_i_pair.sum),
      .b       (zsum_i_pair.carry),
      .carry_in(1'b0),
      .sum     (zsum_i)
  );

  assign zsum_q_terms = {zqc_q.sum, zqc_q.carry, ~zis_q.sum, ~zis_q.carry, RotRound + SumW'(2)};

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_zsum_q_csa (
      .terms(zsum_q_terms),
      .sum  (zsum_q_pair.sum),
      .carry(zsum_q_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_zsum_q_add (
      .a       (zsum_q_pair.sum),
      .b       (zsum_q_pair.carry),
      .carry_in(1'b0),
      .sum     (zsum_q)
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

  always_ff @(posedge clk) begin
    zic_q        <= zic;
    zqs_q        <= zqs;
    zqc_q        <= zqc;
    zis_q        <= zis;
    dfe1_q       <= dfe;

    zsum_i_q     <= zsum_i;
    zsum_q_q     <= zsum_q;
    dfe2_q       <= dfe1_q;

    ysum_i_q     <= YW'(zsum_i_q >>> TrigShift) + YW'(dfe2_q.i);
    ysum_q_q     <= YW'(zsum_q_q >>> TrigShift) + YW'(dfe2_q.q);

    y_q          <= y_next;
    y_i_digits_q <= y_i_digits;
    y_q_digits_q <= y_q_digits;
  end

  // ---------------------------------------------------------------------------
  // Error rotation, e exp(+j 2 pi phi)
  // ---------------------------------------------------------------------------
  pair_t                    eic_q;
  pair_t                    eqs_q;
  pair_t                    eis_q;
  pair_t                    eqc_q;
  logic signed [  SumW-1:0] esum_i_q;
  logic signed [  SumW-1:0] esum_q_q;
  cplx_t                    err_ffe1_q;
  cplx_t                    err1_q;
  cplx_t                    err2_q;
  cplx_t                    err3_q;
  pair_t                    eic;
  pair_t                    eqs;
  pair_t                    eis;
  pair_t                    eqc;
  logic        [5*SumW-1:0] esum_i_terms;
  logic        [5*SumW-1:0] esum_q_terms;
  pair_t                    esum_i_pair;
  pair_t                    esum_q_pair;
  word_t                    esum_i;
  word_t                    esum_q;

  // Products in carry-save form
  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_eic (
      .x     (err.i),
      .digits(err_cos_digits_q),
      .sum   (eic.sum),
      .carry (eic.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_eqs (
      .x     (err.q),
      .digits(err_sin_digits_q),
      .sum   (eqs.sum),
      .carry (eqs.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_eis (
      .x     (err.i),
      .digits(err_sin_digits_q),
      .sum   (eis.sum),
      .carry (eis.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_eqc (
      .x     (err.q),
      .digits(err_cos_digits_q),
      .sum   (eqc.sum),
      .carry (eqc.carry)
  );

  // first + second + bias, or first - second + bias
  assign esum_i_terms = {eic_q.sum, eic_q.carry, ~eqs_q.sum, ~eqs_q.carry, RotRound + SumW'(2)};

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_esum_i_csa (
      .terms(esum_i_terms),
      .sum  (esum_i_pair.sum),
      .carry(esum_i_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_esum_i_add (
      .a       (esum_i_pair.sum),
      .b       (esum_i_pair.carry),
      .carry_in(1'b0),
      .sum     (esum_i)
  );

  assign esum_q_terms = {eis_q.sum, eis_q.carry, eqc_q.sum, eqc_q.carry, RotRound};

  tqm_csa #(
      .Width(SumW),
      .Terms(5)
  ) u_esum_q_csa (
      .terms(esum_q_terms),
      .sum  (esum_q_pair.sum),
      .carry(esum_q_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_esum_q_add (
      .a       (esum_q_pair.sum),
      .b       (esum_q_pair.carry),
      .carry_in(1'b0),
      .sum     (esum_q)
  );

  always_ff @(posedge clk) begin
    if (err_valid) begin
      eic_q <= eic;
      eqs_q <= eqs;
      eis_q <= eis;
      eqc_q <= eqc;
    end
    err1_q       <= err;

    esum_i_q     <= esum_i;
    esum_q_q     <= esum_q;
    err2_q       <= err1_q;

    err_ffe1_q.i <= sat_data(YW'(esum_i_q >>> TrigShift));
    err_ffe1_q.q <= sat_data(YW'(esum_q_q >>> TrigShift));
    err3_q       <= err2_q;

    err_ffe_q    <= err_ffe1_q;
    err_dfe_q    <= err3_q;
  end

endmodule
