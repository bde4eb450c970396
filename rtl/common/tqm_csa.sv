// =============================================================================
// tqm_csa.sv : carry-save adder tree
// =============================================================================

module tqm_csa #(
    parameter int unsigned Width = 32,
    parameter int unsigned Terms = 3
) (
    input  logic [Terms*Width-1:0] terms,
    output logic [      Width-1:0] sum,
    output logic [      Width-1:0] carry
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = Terms;
    for (int level = 0; level < levels; level++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  // ---------------------------------------------------------------------------
  // Levels of 3:2 compressors
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Levels:0][Terms-1:0][Width-1:0] rows;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < Terms; r++) begin : g_term
    assign rows[0][r] = terms[r*Width+:Width];
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned In = rows_after(l);
    localparam int unsigned Groups = In / 3;
    localparam int unsigned Out = 2 * Groups + In % 3;

    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [Width-1:0] a;
      logic [Width-1:0] b;
      logic [Width-1:0] c;

      assign a                = rows[l][3*g];
      assign b                = rows[l][3*g+1];
      assign c                = rows[l][3*g+2];
      assign rows[l+1][2*g]   = a ^ b ^ c;
      assign rows[l+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar r = 3 * Groups; r < In; r++) begin : g_pass
      assign rows[l+1][r-Groups] = rows[l][r];
    end

    for (genvar r = Out; r < Terms; r++) begin : g_idle
      assign rows[l+1][r] = '0;
    end
  end

  assign sum = rows[Levels][0];

  if (Terms > 1) begin : g_carry
    assign carry = rows[Levels][1];
  end else begin : g_no_carry
    assign carry = '0;
  end

endmodule
