// =============================================================================
// tqm_mul_cs.sv : Booth multiplier with carry-save output
// =============================================================================

module tqm_mul_cs #(
    parameter int unsigned XW     = 16,
    parameter int unsigned Digits = 8,
    parameter int unsigned Width  = 32
) (
    input  logic signed [    XW-1:0]      x,
    input  logic        [Digits-1:0][2:0] digits,
    output logic        [ Width-1:0]      sum,
    output logic        [ Width-1:0]      carry
);

  localparam int unsigned Neg = 2;
  localparam int unsigned One = 1;
  localparam int unsigned Two = 0;

  logic [Width-1:0] x_wide;
  logic [(Digits+1)*Width-1:0] rows;

  assign x_wide = Width'(x);

  // Partial products, one and two never set together
  always_comb begin
    rows = '0;
    for (int d = 0; d < Digits; d++) begin
      logic [Width-1:0] row;
      row = ({Width{digits[d][One]}} & x_wide) | ({Width{digits[d][Two]}} & (x_wide << 1));
      row = row ^ {Width{digits[d][Neg]}};
      rows[d*Width+:Width] = row << (2 * d);
      rows[Digits*Width+2*d] = digits[d][Neg];
    end
  end

  tqm_csa #(
      .Width(Width),
      .Terms(Digits + 1)
  ) u_csa (
      .terms(rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
