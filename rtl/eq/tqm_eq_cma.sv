// =============================================================================
// tqm_eq_cma.sv : CMA error and short CMA cost
// =============================================================================

module tqm_eq_cma
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic clk,

    input logic square_valid,
    input logic power_valid,
    input logic dev_valid,
    input logic prod_valid,
    input logic err_valid,
    input logic cost_valid,

    input cplx_t            z,
    input qam_e             qam,
    input logic  [MetW-1:0] cost_old,
    input logic             frozen,

    output cplx_t            err,
    output logic  [MetW-1:0] cost
);

  localparam int unsigned ProdW = 2 * DataW;
  localparam int unsigned PowerW = ProdW;
  localparam int unsigned DevW = PowerW + 2;
  localparam int unsigned DiffW = MetW + 2;
  localparam int unsigned Digits = (DataW + 1) / 2;

  typedef logic signed [DevW-1:0] dev_w_t;
  typedef logic [DevW-1:0] word_t;

  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic logic signed [DataW-1:0] sat_data(input dev_w_t value);
    if (value > DevW'(DataMax)) return DataMax;
    if (value < DevW'(DataMin)) return DataMin;
    return DataW'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Modulus deviation m = rsat(mag2(z) - R2, 12, 16)
  // ---------------------------------------------------------------------------
  pair_t                   square_i_q;
  pair_t                   square_q_q;
  dev_w_t                  offset_q;
  word_t                   dev_sum_q;
  logic signed [DataW-1:0] dev_q;
  digits_t                 dev_digits_q;
  dev_w_t                  dev_full;
  logic signed [DataW-1:0] dev_next;
  digits_t                 zi_digits;
  digits_t                 zq_digits;
  digits_t                 dev_digits;
  pair_t                   square_i;
  pair_t                   square_q;
  pair_t                   dev_pair;
  word_t                   dev_sum;

  // Squares in carry-save form
  tqm_booth #(
      .Width(DataW)
  ) u_zi_digits (
      .value (z.i),
      .negate(1'b0),
      .digits(zi_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_zq_digits (
      .value (z.q),
      .negate(1'b0),
      .digits(zq_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (DevW)
  ) u_square_i (
      .x     (z.i),
      .digits(zi_digits),
      .sum   (square_i.sum),
      .carry (square_i.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (DevW)
  ) u_square_q (
      .x     (z.q),
      .digits(zq_digits),
      .sum   (square_q.sum),
      .carry (square_q.carry)
  );

  // Power less R2, the subtrahend as ~offset + 1. The power stays below 2^31,
  // so the sum of the squares needs no truncation before the subtract.
  tqm_csa #(
      .Width(DevW),
      .Terms(6)
  ) u_dev_csa (
      .terms({square_i_q, square_q_q, ~offset_q, DevW'(1)}),
      .sum  (dev_pair.sum),
      .carry(dev_pair.carry)
  );

  tqm_add_split #(
      .Width(DevW)
  ) u_dev_add (
      .a       (dev_pair.sum),
      .b       (dev_pair.carry),
      .carry_in(1'b0),
      .sum     (dev_sum)
  );

  // The deviation is recoded in its own stage, so that the products start
  // from registered digits.
  assign dev_full = $signed(dev_sum_q) >>> CmaMShift;
  assign dev_next = sat_data(dev_full);

  tqm_booth #(
      .Width(DataW)
  ) u_dev_digits (
      .value (dev_next),
      .negate(1'b0),
      .digits(dev_digits)
  );

  // The rounding half is folded into R2, which is registered beside the
  // squares to keep the constellation decode off the subtract.
  always_ff @(posedge clk) begin
    if (square_valid) begin
      square_i_q <= square_i;
      square_q_q <= square_q;
      offset_q   <= $signed((DevW)'(cma_r2(qam))) - DevW'(2 ** (CmaMShift - 1));
    end
    if (power_valid) dev_sum_q <= dev_sum;
    if (dev_valid) begin
      dev_q        <= dev_next;
      dev_digits_q <= dev_digits;
    end
  end

  // ---------------------------------------------------------------------------
  // Error e = rsat(z m, 13, 16)
  // ---------------------------------------------------------------------------
  pair_t            prod_i_q;
  pair_t            prod_q_q;
  logic  [MetW-1:0] dev_abs_q;
  pair_t            prod_i;
  pair_t            prod_q;
  pair_t            err_i_pair;
  pair_t            err_q_pair;
  word_t            err_i_sum;
  word_t            err_q_sum;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (DevW)
  ) u_prod_i (
      .x     (z.i),
      .digits(dev_digits_q),
      .sum   (prod_i.sum),
      .carry (prod_i.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (DevW)
  ) u_prod_q (
      .x     (z.q),
      .digits(dev_digits_q),
      .sum   (prod_q.sum),
      .carry (prod_q.carry)
  );

  // Rounding half and the final add of each product
  tqm_csa #(
      .Width(DevW),
      .Terms(3)
  ) u_err_i_csa (
      .terms({prod_i_q, DevW'(2 ** (CmaEShift - 1))}),
      .sum  (err_i_pair.sum),
      .carry(err_i_pair.carry)
  );

  tqm_csa #(
      .Width(DevW),
      .Terms(3)
  ) u_err_q_csa (
      .terms({prod_q_q, DevW'(2 ** (CmaEShift - 1))}),
      .sum  (err_q_pair.sum),
      .carry(err_q_pair.carry)
  );

  tqm_add_split #(
      .Width(DevW)
  ) u_err_i_add (
      .a       (err_i_pair.sum),
      .b       (err_i_pair.carry),
      .carry_in(1'b0),
      .sum     (err_i_sum)
  );

  tqm_add_split #(
      .Width(DevW)
  ) u_err_q_add (
      .a       (err_q_pair.sum),
      .b       (err_q_pair.carry),
      .carry_in(1'b0),
      .sum     (err_q_sum)
  );

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      prod_i_q  <= prod_i;
      prod_q_q  <= prod_q;
      dev_abs_q <= MetW'($unsigned(dev_q[DataW-1] ? -(DataW + 1)'(dev_q) : (DataW + 1)'(dev_q)));
    end
    if (err_valid) begin
      err.i <= sat_data($signed(err_i_sum) >>> CmaEShift);
      err.q <= sat_data($signed(err_q_sum) >>> CmaEShift);
    end
  end

  // ---------------------------------------------------------------------------
  // Cost average, held on a frozen slot
  // ---------------------------------------------------------------------------
  logic signed [DiffW-1:0] diff_q;
  logic        [ MetW-1:0] cost_hold_q;
  logic                    frozen_q;

  always_ff @(posedge clk) begin
    if (err_valid) begin
      diff_q      <= $signed(DiffW'(dev_abs_q) - DiffW'(cost_old));
      cost_hold_q <= cost_old;
      frozen_q    <= frozen;
    end
    if (cost_valid) begin
      cost <= frozen_q ? cost_hold_q :
          MetW'($unsigned($signed({2'b00, cost_hold_q}) + (diff_q >>> CostShift)));
    end
  end

endmodule
