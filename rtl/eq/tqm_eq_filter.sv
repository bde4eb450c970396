// =============================================================================
// tqm_eq_filter.sv : filter sum tree and output rounding
// =============================================================================

module tqm_eq_filter
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic clk,

    input logic tree_ffe_valid,
    input logic fold_valid,
    input logic z_valid,

    input lane_res_t [EqLanes-1:0] prod,
    input logic                    dfe_on,

    output cplx_t z
);

  typedef logic signed [TreeW-1:0] tree_w_t;

  function automatic logic signed [DataW-1:0] round_sat(input tree_w_t sum,
                                                        input int unsigned shift);
    tree_w_t rounded;
    rounded = (sum + (TreeW'(1) <<< (shift - 1))) >>> shift;
    if (rounded > TreeW'(DataMax)) return DataMax;
    if (rounded < TreeW'(DataMin)) return DataMin;
    return DataW'(rounded);
  endfunction

  // Ripple carries of the synthesized adders are too slow over the full
  // width, so the upper half is added for both carries and then selected.
  // The forced carry enters through an extra low bit, and the halves are
  // picked by gates, because synthesis would otherwise merge the two upper
  // adders back into one ripple.
  localparam int unsigned LowW = TreeW / 2;

  function automatic tree_w_t add_split(input tree_w_t a, input tree_w_t b);
    logic [        LowW:0] low;
    logic [TreeW-LowW-1:0] high;
    logic [TreeW-LowW-1:0] select;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  TreeW-LowW:0] high_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    low        = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]};
    high       = a[TreeW-1:LowW] + b[TreeW-1:LowW];
    high_carry = {a[TreeW-1:LowW], 1'b1} + {b[TreeW-1:LowW], 1'b1};
    select     = {(TreeW - LowW) {low[LowW]}};
    return {(select & high_carry[TreeW-LowW:1]) | (~select & high), low[LowW-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Lane inputs
  // ---------------------------------------------------------------------------
  // The FFE sum takes lanes 0 to 15 only, because lanes 16 to 19 carry the tap
  // energy of the next slot in the same cycle.
  tree_w_t lvl0_i[EqLanes];
  tree_w_t lvl0_q[EqLanes];

  always_comb begin
    for (int lane = 0; lane < EqLanes; lane++) begin
      if (tree_ffe_valid && lane >= FfeTaps) begin
        lvl0_i[lane] = '0;
        lvl0_q[lane] = '0;
      end else begin
        lvl0_i[lane] = TreeW'(prod[lane].i);
        lvl0_q[lane] = TreeW'(prod[lane].q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum tree, 24 to 12 to 6 to 3 to 2 to 1
  // ---------------------------------------------------------------------------
  // The DFE products run a cycle ahead of the FFE products of their slot.
  // The DFE sum S_d leaves the last adder as the FFE sum reaches level 4,
  // where lanes 16 to 23 left an empty place, so 32 S_d takes that place and
  // is added before the one rounding.
  tree_w_t lvl1_i [12];
  tree_w_t lvl1_q [12];
  tree_w_t lvl2_i [ 6];
  tree_w_t lvl2_q [ 6];
  tree_w_t lvl3_i [ 3];
  tree_w_t lvl3_q [ 3];
  tree_w_t lvl4_i [ 2];
  tree_w_t lvl4_q [ 2];
  tree_w_t sum_i;
  tree_w_t sum_q;
  tree_w_t last_i;
  tree_w_t last_q;
  tree_w_t fold_i;
  tree_w_t fold_q;

  assign last_i = add_split(lvl4_i[0], lvl4_i[1]);
  assign last_q = add_split(lvl4_q[0], lvl4_q[1]);
  assign fold_i = dfe_on ? last_i <<< DfeFold : '0;
  assign fold_q = dfe_on ? last_q <<< DfeFold : '0;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 12; k++) begin
      lvl1_i[k] <= add_split(lvl0_i[2*k], lvl0_i[2*k+1]);
      lvl1_q[k] <= add_split(lvl0_q[2*k], lvl0_q[2*k+1]);
    end
    for (int k = 0; k < 6; k++) begin
      lvl2_i[k] <= add_split(lvl1_i[2*k], lvl1_i[2*k+1]);
      lvl2_q[k] <= add_split(lvl1_q[2*k], lvl1_q[2*k+1]);
    end
    for (int k = 0; k < 3; k++) begin
      lvl3_i[k] <= add_split(lvl2_i[2*k], lvl2_i[2*k+1]);
      lvl3_q[k] <= add_split(lvl2_q[2*k], lvl2_q[2*k+1]);
    end
    lvl4_i[0] <= add_split(lvl3_i[0], lvl3_i[1]);
    lvl4_q[0] <= add_split(lvl3_q[0], lvl3_q[1]);
    lvl4_i[1] <= fold_valid ? fold_i : lvl3_i[2];
    lvl4_q[1] <= fold_valid ? fold_q : lvl3_q[2];
    sum_i     <= last_i;
    sum_q     <= last_q;
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (z_valid) begin
      z.i <= round_sat(sum_i, ZShift);
      z.q <= round_sat(sum_q, ZShift);
    end
  end

endmodule
