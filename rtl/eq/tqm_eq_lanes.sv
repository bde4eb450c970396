// =============================================================================
// tqm_eq_lanes.sv : shared lanes and their operand schedule
// =============================================================================

module tqm_eq_lanes
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic clk,

    // slots present a cycle ahead of each lane cycle
    input logic upd_dfe_valid,
    input logic upd_ffe_valid,
    input logic energy_lo_valid,
    input logic energy_hi_valid,
    input logic flt_dfe_valid,
    input logic flt_ffe_valid,

    // update operands, previous symbol, the error as read and registered
    input cplx_t                err_rd,
    input dline_t [DfeTaps-1:0] dline_old,
    input cplx_t                err_rd_q,
    input cplx_t  [FfeTaps-1:0] xline_old,

    // tap energy operands, read row of each group
    input logic                                  energy_lo_odd,
    input logic                                  energy_hi_odd,
    input coef_row_t                             energy_lo_coef,
    input coef_t     [DfeTaps-2*EnergyLanes-1:0] energy_hi_coef,

    // filter operands
    input coef_row_t               coef_new,
    input dline_t    [DfeTaps-1:0] dline_new,
    input cplx_t     [FfeTaps-1:0] xline_new,

    output lane_res_t [EqLanes-1:0] res
);

  localparam int unsigned NumOps = 6;

  // Operations claimed per lane: DFE update, FFE update, energy low group,
  // energy high group, DFE filter, FFE filter
  logic [EqLanes-1:0][NumOps-1:0] claims;

  localparam int unsigned HiLanes = (DfeTaps - 2 * EnergyLanes) / 2;

  for (genvar lane = 0; lane < EqLanes; lane++) begin : g_lane
    cplx_t energy_lo_a;
    cplx_t energy_lo_b;
    cplx_t energy_hi_a;
    cplx_t energy_hi_b;
    cplx_t a;
    cplx_t b;
    logic  conj;
    logic  square;

    // Operation claims and energy operands of this lane
    if (lane < EnergyBase) begin : g_main
      assign claims[lane] = {flt_ffe_valid, flt_dfe_valid, 2'b00, upd_ffe_valid, upd_dfe_valid};
      assign energy_lo_a  = '0;
      assign energy_lo_b  = '0;
      assign energy_hi_a  = '0;
      assign energy_hi_b  = '0;
    end else begin : g_energy
      localparam int unsigned Pair = 2 * (lane - EnergyBase);

      assign energy_lo_a = energy_lo_odd ? filt_coef(
          energy_lo_coef.dfe[Pair]
      ) : filt_coef(
          energy_lo_coef.ffe[Pair]
      );
      assign energy_lo_b = energy_lo_odd ? filt_coef(
          energy_lo_coef.dfe[Pair+1]
      ) : filt_coef(
          energy_lo_coef.ffe[Pair+1]
      );

      if (lane < EnergyBase + HiLanes) begin : g_hi
        assign claims[lane] = {
          1'b0, flt_dfe_valid, energy_hi_valid & energy_hi_odd, energy_lo_valid, 1'b0, upd_dfe_valid
        };
        assign energy_hi_a = filt_coef(energy_hi_coef[Pair]);
        assign energy_hi_b = filt_coef(energy_hi_coef[Pair+1]);
      end else begin : g_lo
        assign claims[lane] = {1'b0, flt_dfe_valid, 1'b0, energy_lo_valid, 1'b0, upd_dfe_valid};
        assign energy_hi_a  = '0;
        assign energy_hi_b  = '0;
      end
    end

    // Operand merge. The claims are resolved to one hot and the operands
    // merged by gates into the operand flops of the lane, so the slot valid
    // fan-out ends a cycle ahead of the multipliers.
    logic  [NumOps-1:0] pick;
    cplx_t              ops_a[NumOps];
    cplx_t              ops_b[NumOps];

    always_comb begin
      for (int op = 0; op < NumOps; op++) begin
        pick[op] = claims[lane][op] & ~|(claims[lane] & NumOps'((1 << op) - 1));
      end
    end

    assign ops_a[0] = err_rd;
    assign ops_b[0] = dline_operand(dline_old[lane]);
    assign ops_a[1] = err_rd_q;
    assign ops_b[1] = xline_old[lane%FfeTaps];
    assign ops_a[2] = energy_lo_a;
    assign ops_b[2] = energy_lo_b;
    assign ops_a[3] = energy_hi_a;
    assign ops_b[3] = energy_hi_b;
    assign ops_a[4] = filt_coef(coef_new.dfe[lane]);
    assign ops_b[4] = dline_operand(dline_new[lane]);
    assign ops_a[5] = filt_coef(coef_new.ffe[lane%FfeTaps]);
    assign ops_b[5] = xline_new[lane%FfeTaps];

    always_comb begin
      a = '0;
      b = '0;
      for (int op = 0; op < NumOps; op++) begin
        a = a | (ops_a[op] & {$bits(cplx_t) {pick[op]}});
        b = b | (ops_b[op] & {$bits(cplx_t) {pick[op]}});
      end
    end

    assign conj   = pick[0] | pick[1];
    assign square = pick[2] | pick[3];

    tqm_eq_lane u_lane (
        .clk   (clk),
        .a     (a),
        .b     (b),
        .conj  (conj),
        .square(square),
        .res   (res[lane])
    );
  end

endmodule
