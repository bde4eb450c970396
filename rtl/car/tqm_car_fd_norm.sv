// =============================================================================
// tqm_car_fd_norm.sv : frequency detector input normalization
// =============================================================================

module tqm_car_fd_norm
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
#(
    localparam int unsigned Digits = (DataW + 1) / 2
) (
    input  logic                            clk,
    input  cplx_t                           y,
    input  logic        [  Digits-1:0][2:0] gain_digits,
    input  logic        [FdShiftW-1:0]      shift,
    output cplx_t                           u_q,
    output logic        [  Digits-1:0][2:0] u_i_digits_q,
    output logic        [  Digits-1:0][2:0] u_q_digits_q,
    output logic signed [   DataW-1:0]      u_i_copy_q,
    output logic        [  Digits-1:0][2:0] u_q_digits_copy_q
);

  localparam int unsigned WideW = 34;

  typedef logic [WideW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A product in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // The limit test reads the rounded sum before the shift, with a mask of
  // the bits at 15 + shift and above, so it runs beside the shifter.
  function automatic logic signed [DataW-1:0] shift_sat(input word_t value, input word_t mask,
                                                        input logic [FdShiftW-1:0] amount);
    // Only the low 16 bits of the shifted sum are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [WideW-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    over;
    shifted = $signed(value) >>> amount;
    over    = |((value ^ {WideW{value[WideW-1]}}) & mask);
    if (over) return value[WideW-1] ? 16'sh8000 : 16'sh7fff;
    return DataW'(shifted);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: gain products
  // ---------------------------------------------------------------------------
  pair_t                prod_i_q;
  pair_t                prod_q_q;
  word_t                round_q;
  logic  [FdShiftW-1:0] shift1_q;
  pair_t                prod_i;
  pair_t                prod_q;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_prod_i (
      .x     (y.i),
      .digits(gain_digits),
      .sum   (prod_i.sum),
      .carry (prod_i.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_prod_q (
      .x     (y.q),
      .digits(gain_digits),
      .sum   (prod_q.sum),
      .carry (prod_q.carry)
  );

  always_ff @(posedge clk) begin
    prod_i_q <= prod_i;
    prod_q_q <= prod_q;
    round_q  <= shift == '0 ? '0 : WideW'(1) << (shift - 1'b1);
    shift1_q <= shift;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: rounded sums
  // ---------------------------------------------------------------------------
  word_t                sum_i_q;
  word_t                sum_q_q;
  word_t                over_mask_q;
  logic  [FdShiftW-1:0] shift2_q;
  pair_t                round_i_pair;
  pair_t                round_q_pair;
  word_t                sum_i;
  word_t                sum_q;

  tqm_csa #(
      .Width(WideW),
      .Terms(3)
  ) u_round_i_csa (
      .terms({prod_i_q, round_q}),
      .sum  (round_i_pair.sum),
      .carry(round_i_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_round_i_add (
      .a       (round_i_pair.sum),
      .b       (round_i_pair.carry),
      .carry_in(1'b0),
      .sum     (sum_i)
  );

  tqm_csa #(
      .Width(WideW),
      .Terms(3)
  ) u_round_q_csa (
      .terms({prod_q_q, round_q}),
      .sum  (round_q_pair.sum),
      .carry(round_q_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_round_q_add (
      .a       (round_q_pair.sum),
      .b       (round_q_pair.carry),
      .carry_in(1'b0),
      .sum     (sum_q)
  );

  always_ff @(posedge clk) begin
    sum_i_q     <= sum_i;
    sum_q_q     <= sum_q;
    over_mask_q <= ~((WideW'(1) << (6'(shift1_q) + 6'd15)) - 1'b1);
    shift2_q    <= shift1_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: shift and limit, digits of u
  // ---------------------------------------------------------------------------
  cplx_t   u;
  digits_t u_i_digits;
  digits_t u_q_digits;

  assign u.i = shift_sat(sum_i_q, over_mask_q, shift2_q);
  assign u.q = shift_sat(sum_q_q, over_mask_q, shift2_q);

  tqm_booth #(
      .Width(DataW)
  ) u_u_i_digits (
      .value (u.i),
      .negate(1'b0),
      .digits(u_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_u_q_digits (
      .value (u.q),
      .negate(1'b0),
      .digits(u_q_digits)
  );

  // The block is kept, because synthesis would join the odd bits of u with
  // the signs of its digits, and one flop would then drive both an operand and
  // a whole row of partial products.
  (* keep *)
  always_ff @(posedge clk) begin
    u_q               <= u;
    u_i_digits_q      <= u_i_digits;
    u_q_digits_q      <= u_q_digits;
    // Copies for the second product of u
    u_i_copy_q        <= u.i;
    u_q_digits_copy_q <= u_q_digits;
  end

endmodule
