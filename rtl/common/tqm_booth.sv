// =============================================================================
// tqm_booth.sv : radix-4 Booth recoder
// =============================================================================

module tqm_booth #(
    parameter  int unsigned Width  = 16,
    localparam int unsigned Digits = (Width + 1) / 2
) (
    input  logic [ Width-1:0]      value,
    input  logic                   negate,
    output logic [Digits-1:0][2:0] digits
);

  // Digit fields
  localparam int unsigned Neg = 2;
  localparam int unsigned One = 1;
  localparam int unsigned Two = 0;

  logic [2*Digits:0] bits;

  // Flipping every sign negates the product, zero digits included, because a
  // negated zero row is all ones plus its sign bit.
  assign bits = {{(2 * Digits - Width + 1) {value[Width-1]}}, value[Width-2:0], 1'b0};

  for (genvar d = 0; d < Digits; d++) begin : g_digit
    logic [2:0] window;

    assign window         = bits[2*d+:3];
    assign digits[d][Neg] = window[2] ^ negate;
    assign digits[d][One] = window[1] ^ window[0];
    assign digits[d][Two] = (window == 3'b100) || (window == 3'b011);
  end

endmodule
