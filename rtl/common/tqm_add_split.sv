// =============================================================================
// tqm_add_split.sv : carry-select adder of two halves
// =============================================================================

module tqm_add_split #(
    parameter int unsigned Width = 32,
    parameter int unsigned LowW  = Width / 2
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned HighW = Width - LowW;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [ LowW+1:0] low;
  logic [  HighW:0] high_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HighW-1:0] high;
  logic [HighW-1:0] select;

  // Ripple carries of the synthesized adders are too slow over the full
  // width, so the upper half is added for both carries and then selected.
  // Each forced carry enters through an extra low bit and the halves are
  // picked by gates, because synthesis would otherwise merge the two upper
  // adders back into one ripple.
  assign low        = {1'b0, a[LowW-1:0], carry_in} + {1'b0, b[LowW-1:0], carry_in};
  assign high       = a[Width-1:LowW] + b[Width-1:LowW];
  assign high_carry = {a[Width-1:LowW], 1'b1} + {b[Width-1:LowW], 1'b1};
  assign select     = {HighW{low[LowW+1]}};
  assign sum        = {(select & high_carry[HighW:1]) | (~select & high), low[LowW:1]};

endmodule
