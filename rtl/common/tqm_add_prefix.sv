// =============================================================================
// tqm_add_prefix.sv : parallel-prefix adder
// =============================================================================

module tqm_add_prefix #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned Levels = $clog2(Width);

  logic [Width-1:0]            half;
  // The carry out and the last propagate level have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ Levels:0][Width-1:0] carry_gen;
  logic [ Levels:0][Width-1:0] propagate;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bit terms, the carry in folded into bit 0
  assign half         = a ^ b;
  assign carry_gen[0] = (a & b) | {{(Width - 1) {1'b0}}, half[0] & carry_in};
  assign propagate[0] = half;

  // Kogge-Stone levels, so that no carry passes more than Levels cells
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;

    for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : g_bit
      if (bit_index >= Span) begin : g_merge
        assign carry_gen[level+1][bit_index] = carry_gen[level][bit_index] |
            (propagate[level][bit_index] & carry_gen[level][bit_index-Span]);
        assign propagate[level+1][bit_index] = propagate[level][bit_index] &
            propagate[level][bit_index-Span];
      end else begin : g_pass
        assign carry_gen[level+1][bit_index] = carry_gen[level][bit_index];
        assign propagate[level+1][bit_index] = propagate[level][bit_index];
      end
    end
  end

  assign sum = half ^ {carry_gen[Levels][Width-2:0], carry_in};

endmodule
