// =============================================================================
// tqm_eq_energy.sv : tap energy sum from the idle lanes
// =============================================================================

module tqm_eq_energy
  import tqm_eq_pkg::*;
(
    input logic clk,

    input logic lo_sum_valid,
    input logic total_valid,
    input logic energy_valid,

    input  lane_res_t [EnergyLanes-1:0] squares,
    output logic      [       MetW-1:0] energy
);

  localparam int unsigned TotalW = EnergyW + 1;

  typedef logic [EnergyW-1:0] energy_w_t;

  // ---------------------------------------------------------------------------
  // Sum tree, 16 to 8 to 4 to 2 to 1
  // ---------------------------------------------------------------------------
  // Adder inputs, level by level
  energy_w_t add_a  [15];
  energy_w_t add_b  [15];
  energy_w_t add_sum[15];
  energy_w_t lvl1   [ 8];
  energy_w_t lvl2   [ 4];
  energy_w_t lvl3   [ 2];
  energy_w_t sum;

  for (genvar k = 0; k < EnergyLanes; k++) begin : g_lvl1
    assign add_a[k] = EnergyW'(unsigned'(squares[k].i));
    assign add_b[k] = EnergyW'(unsigned'(squares[k].q));
  end

  for (genvar k = 0; k < 4; k++) begin : g_lvl2
    assign add_a[8+k] = lvl1[2*k];
    assign add_b[8+k] = lvl1[2*k+1];
  end

  for (genvar k = 0; k < 2; k++) begin : g_lvl3
    assign add_a[12+k] = lvl2[2*k];
    assign add_b[12+k] = lvl2[2*k+1];
  end

  assign add_a[14] = lvl3[0];
  assign add_b[14] = lvl3[1];

  for (genvar k = 0; k < 15; k++) begin : g_add
    tqm_add_split #(
        .Width(EnergyW)
    ) u_add (
        .a       (add_a[k]),
        .b       (add_b[k]),
        .carry_in(1'b0),
        .sum     (add_sum[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < EnergyLanes; k++) lvl1[k] <= add_sum[k];
    for (int k = 0; k < 4; k++) lvl2[k] <= add_sum[8+k];
    for (int k = 0; k < 2; k++) lvl3[k] <= add_sum[12+k];
    sum <= add_sum[14];
  end

  // ---------------------------------------------------------------------------
  // Two groups, rounding to the metric width
  // ---------------------------------------------------------------------------
  energy_w_t              lo_sum_q;
  logic      [TotalW-1:0] total_q;
  logic      [TotalW-1:0] rounded;
  logic      [TotalW-1:0] total;

  tqm_add_split #(
      .Width(TotalW)
  ) u_total_add (
      .a       (TotalW'(lo_sum_q)),
      .b       (TotalW'(sum)),
      .carry_in(1'b0),
      .sum     (total)
  );

  assign rounded = (total_q + TotalW'(2 ** (EnergyShift - 1))) >> EnergyShift;

  always_ff @(posedge clk) begin
    if (lo_sum_valid) lo_sum_q <= sum;
    if (total_valid) total_q <= total;
    if (energy_valid) energy <= rounded > TotalW'(2 ** MetW - 1) ? '1 : MetW'(rounded);
  end

endmodule
