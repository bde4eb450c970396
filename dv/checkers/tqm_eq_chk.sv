// =============================================================================
// tqm_eq_chk.sv : equalizer interface and lane schedule assertions
// =============================================================================

module tqm_eq_chk
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic     [ LastLive:0]      live,
    input logic                        slot_valid,
    input logic                        eq_rd_valid,
    input logic                        eq_line_rd_valid,
    input logic                        coef_rd_valid,
    input logic                        eq_wr_valid,
    input logic                        eq_line_wr_valid,
    input logic                        coef_wr_valid,
    input logic                        pair_valid,
    input logic                        gate_valid,
    input logic                        err_valid,
    input logic                        eqout_valid,
    input cplx_t                       eqout_ffe,
    input eq_ctx_t                     eq_wr_data,
    input eq_mode_e                    wr_mode,
    input qam_e                        wr_qam,
    input logic                        limit_on,
    input logic     [        7:0]      limit,
    input coef_t    [DfeTaps-1:0]      dfe_new,
    input logic     [EqLanes-1:0][5:0] lane_claims
);

  function automatic logic tap_within(input logic signed [CoefW-1:0] value,
                                      input logic [7:0] bound);
    logic signed [CoefW:0] high;
    high = (CoefW + 1)'({bound, DfeLimitShift'(0)});
    return (CoefW + 1)'(value) <= high && (CoefW + 1)'(value) >= -high;
  endfunction

  function automatic logic taps_within(input coef_t [DfeTaps-1:0] taps, input logic [7:0] bound);
    logic ok;
    ok = 1'b1;
    for (int tap = 0; tap < DfeTaps; tap++) begin
      ok = ok && tap_within(taps[tap].i, bound) && tap_within(taps[tap].q, bound);
    end
    return ok;
  endfunction

  function automatic logic entry_within(input dline_t entry, input qam_e qam);
    logic signed [DLineW:0] high;
    high = (DLineW + 1)'(dline_limit(qam));
    return (DLineW + 1)'(entry.i) <= high && (DLineW + 1)'(entry.i) >= -high &&
        (DLineW + 1)'(entry.q) <= high && (DLineW + 1)'(entry.q) >= -high;
  endfunction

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
  // Blind DFE bounds
  // ---------------------------------------------------------------------------
  a_blind_entry_limited :
  assert property (eq_wr_valid && wr_mode != EQ_LMS |-> entry_within(eq_wr_data.dfe_new, wr_qam));
  // The new DFE row is checked a cycle after it is loaded, with the slot
  // fields of that cycle
  a_cma_taps_limited :
  assert property (live[TCoefDfe+1] && limit_on |-> taps_within(dfe_new, limit));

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
    .eq_wr_data      (seg_eq.wr_data),
    .wr_mode         (desc[DescWr].eq_mode),
    .wr_qam          (desc[DescWr].qam),
    .limit_on        (u_update.limit_q),
    .limit           (desc[DescStep+1].dfe_limit),
    .dfe_new         (u_update.coef_new.dfe),
    .lane_claims     (u_lanes.claims)
);
