// =============================================================================
// tqm_eq_chk.sv : equalizer interface and lane schedule assertions
// =============================================================================

module tqm_eq_chk
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic  [ LastLive:0]      live,
    input logic                     slot_valid,
    input logic                     eq_rd_valid,
    input logic                     eq_line_rd_valid,
    input logic                     coef_rd_valid,
    input logic                     eq_wr_valid,
    input logic                     eq_line_wr_valid,
    input logic                     coef_wr_valid,
    input logic                     pair_valid,
    input logic                     gate_valid,
    input logic                     err_valid,
    input logic                     eqout_valid,
    input cplx_t                    eqout_ffe,
    input logic  [EqLanes-1:0][5:0] lane_claims
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Slot spacing
  // ---------------------------------------------------------------------------
  a_slot_spacing :
  assert property (slot_valid |=> !slot_valid [* SlotCycles - 1]);

  // ---------------------------------------------------------------------------
  // Strobes of the slot timeline
  // ---------------------------------------------------------------------------
  a_eq_rd :
  assert property (live[TEqRd+1] |-> eq_rd_valid);
  a_eq_line_rd :
  assert property (live[TEqLineRd+1] |-> eq_line_rd_valid);
  a_coef_rd :
  assert property (live[TCoefRd+1] |-> coef_rd_valid);
  a_gate :
  assert property (live[TGate] |-> gate_valid);
  a_pair :
  assert property (live[TAgcOut] |-> pair_valid);
  a_err :
  assert property (live[TErr] |-> err_valid);
  a_eq_wr :
  assert property (eq_wr_valid == live[TEqWr]);
  a_eq_line_wr :
  assert property (eq_line_wr_valid == live[TEqLineWr]);
  a_coef_wr :
  assert property (coef_wr_valid == live[TCoefWr]);
  a_eqout :
  assert property (eqout_valid == live[TEqOut]);
  a_eqout_x :
  assert property (eqout_valid |-> !$isunknown(eqout_ffe));

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < EqLanes; lane++) begin : g_lane
    a_one_op :
    assert property ($onehot0(lane_claims[lane]));
  end

endmodule

bind tqm_eq tqm_eq_chk u_eq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .live            (live),
    .slot_valid      (slot.valid),
    .eq_rd_valid     (seg_eq.rd_valid),
    .eq_line_rd_valid(seg_eq_line.rd_valid),
    .coef_rd_valid   (seg_coef.rd_valid),
    .eq_wr_valid     (seg_eq.wr_valid),
    .eq_line_wr_valid(seg_eq_line.wr_valid),
    .coef_wr_valid   (seg_coef.wr_valid),
    .pair_valid      (scaled.valid),
    .gate_valid      (gate.valid),
    .err_valid       (err.valid),
    .eqout_valid     (eqout.valid),
    .eqout_ffe       (eqout.ffe),
    .lane_claims     (u_lanes.claims)
);
