// =============================================================================
// tqm_add_wide.sv : carry-select adder of split halves
// =============================================================================

module tqm_add_wide #(
    parameter int unsigned Width = 36,
    parameter int unsigned LowW  = Width / 2
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    output logic [Width-1:0] sum
);

  localparam int unsigned HighW = Width - LowW;

  logic [LowW:0] low;
  logic [HighW-1:0] high;
  logic [HighW-1:0] high_carry;

  // Each half is itself a split adder, so the longest ripple is a quarter of
  // the width. The low half is one bit wider to give its carry out.
  tqm_add_split #(
      .Width(LowW + 1)
  ) u_low (
      .a       ({1'b0, a[LowW-1:0]}),
      .b       ({1'b0, b[LowW-1:0]}),
      .carry_in(1'b0),
      .sum     (low)
  );

  tqm_add_split #(
      .Width(HighW)
  ) u_high (
      .a       (a[Width-1:LowW]),
      .b       (b[Width-1:LowW]),
      .carry_in(1'b0),
      .sum     (high)
  );

  tqm_add_split #(
      .Width(HighW)
  ) u_high_carry (
      .a       (a[Width-1:LowW]),
      .b       (b[Width-1:LowW]),
      .carry_in(1'b1),
      .sum     (high_carry)
  );

  assign sum = {low[LowW] ? high_carry : high, low[LowW-1:0]};

endmodule
