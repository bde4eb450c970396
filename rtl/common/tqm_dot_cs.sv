// =============================================================================
// tqm_dot_cs.sv : sum of Booth products in carry-save form
// =============================================================================

module tqm_dot_cs #(
    parameter int unsigned XW       = 16,
    parameter int unsigned Digits   = 8,
    parameter int unsigned Width    = 32,
    parameter int unsigned Products = 2
) (
    input  logic [Products-1:0][    XW-1:0]      x,
    input  logic [Products-1:0][Digits-1:0][2:0] digits,
    input  logic [   Width-1:0]                  addend,
    output logic [   Width-1:0]                  sum,
    output logic [   Width-1:0]                  carry
);

  localparam int unsigned Neg = 2;
  localparam int unsigned One = 1;
  localparam int unsigned Two = 0;
  localparam int unsigned RowsPerProduct = Digits + 1;
  localparam int unsigned Terms = Products * RowsPerProduct + 1;

  logic [Terms*Width-1:0] rows;

  // Partial products of every product in one tree, one and two never set
  // together
  always_comb begin
    rows = '0;
    for (int p = 0; p < Products; p++) begin
      logic        [Width-1:0] x_wide;
      int unsigned             base;
      x_wide = Width'($signed(x[p]));
      base   = p * RowsPerProduct;
      for (int d = 0; d < Digits; d++) begin
        logic [Width-1:0] row;
        row = ({Width{digits[p][d][One]}} & x_wide) | ({Width{digits[p][d][Two]}} & (x_wide << 1));
        row = row ^ {Width{digits[p][d][Neg]}};
        rows[(base+d)*Width+:Width] = row << (2 * d);
        rows[(base+Digits)*Width+2*d] = digits[p][d][Neg];
      end
    end
    rows[(Terms-1)*Width+:Width] = addend;
  end

  tqm_csa #(
      .Width(Width),
      .Terms(Terms)
  ) u_csa (
      .terms(rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
