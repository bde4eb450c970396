// =============================================================================
// tqm_tim_chk.sv : timing recovery interface and invariant checks
// =============================================================================

module tqm_tim_chk
  import tqm_pkg::*;
  import tqm_tim_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   slot_valid,
    input logic                   slot_init,
    input logic     [   PosW-1:0] slot_tim_step,
    input logic                   rd_valid,
    input logic                   wr_valid,
    input tim_ctx_t               wr_data,
    input logic                   line_rd_valid,
    input logic                   line_wr_valid,
    input line_t                  line_wr_data,
    input logic                   req_valid,
    input logic     [WinOffW-1:0] req_off,
    input logic                   mix_valid,
    input logic                   interp_valid,
    input pair_t                  interp_pair,
    input logic                   mf_valid,
    input pair_t                  mf_pair,
    input logic                   scaled_valid,
    input logic                   gate_valid,
    input logic                   need_valid,
    input logic     [  NeedW-1:0] need_consumed,
    input logic     [  NeedW-1:0] need_count
);

  localparam logic [PosW-1:0] StepCfgMin = 32'h0140_0000;
  localparam logic [PosW-1:0] StepCfgMax = 32'h0A00_0000;

  // The strobe checks look back up to TLastWr cycles, so they start only once
  // that much history has passed since reset.
  logic [5:0] settle;
  logic       armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (!armed) begin
      settle <= settle + 1'b1;
    end
  end

  assign armed = (settle == 6'(TLastWr + 1));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // ---------------------------------------------------------------------------
  // Slot spacing and configuration
  // ---------------------------------------------------------------------------
  a_issue_spacing :
  assert property (slot_valid |=> !slot_valid [* (SlotCycles - 1)]);

  a_step_range :
  assert property (slot_valid && slot_init |-> slot_tim_step inside {[StepCfgMin : StepCfgMax]});

  // ---------------------------------------------------------------------------
  // Strobe timing
  // ---------------------------------------------------------------------------
  a_read_data :
  assert property (rd_valid == $past(slot_valid, TTimRd + 1));
  a_line_read :
  assert property (line_rd_valid == $past(slot_valid, TLineRd + 1));
  a_request :
  assert property (req_valid == ($past(slot_valid, TWinMid) || $past(slot_valid, TWinOn)));
  a_window :
  assert property (mix_valid == ($past(slot_valid, TMixMid) || $past(slot_valid, TMixOn)));
  a_interp :
  assert property (interp_valid == $past(slot_valid, TInterp));
  a_gate :
  assert property (gate_valid == $past(slot_valid, TGate));
  a_mf :
  assert property (mf_valid == $past(slot_valid, TMf));
  a_scaled :
  assert property (scaled_valid == $past(slot_valid, TAgcOut));
  a_need :
  assert property (need_valid == $past(slot_valid, TNeed));
  a_write :
  assert property (wr_valid == $past(slot_valid, TTimWr));
  a_line_write :
  assert property (line_wr_valid == $past(slot_valid, TLineWr));

  // ---------------------------------------------------------------------------
  // Ranges
  // ---------------------------------------------------------------------------
  a_offset :
  assert property (req_valid |-> req_off <= WinOffW'(23));

  a_need_range :
  assert property (need_valid |-> need_count inside {[5 : 27]} && need_consumed <= NeedW'(24));

  a_step_kept :
  assert property (wr_valid |-> wr_data.step inside {[StepMin : StepMax]});

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_known_request :
  assert property (req_valid |-> !$isunknown(req_off));
  a_known_interp :
  assert property (interp_valid |-> !$isunknown(interp_pair));
  a_known_mf :
  assert property (mf_valid |-> !$isunknown(mf_pair));
  a_known_need :
  assert property (need_valid |-> !$isunknown({need_consumed, need_count}));
  a_known_write :
  assert property (wr_valid |-> !$isunknown(wr_data));
  a_known_line :
  assert property (line_wr_valid |-> !$isunknown(line_wr_data));

endmodule

bind tqm_tim tqm_tim_chk u_tqm_tim_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_valid   (slot.valid),
    .slot_init    (slot.slot.init),
    .slot_tim_step(slot.slot.cfg.tim_step),
    .rd_valid     (seg.rd_valid),
    .wr_valid     (seg.wr_valid),
    .wr_data      (seg.wr_data),
    .line_rd_valid(seg_line.rd_valid),
    .line_wr_valid(seg_line.wr_valid),
    .line_wr_data (seg_line.wr_data),
    .req_valid    (win.req_valid),
    .req_off      (win.req_off),
    .mix_valid    (mixwin.valid),
    .interp_valid (interp.valid),
    .interp_pair  (interp.pair),
    .mf_valid     (mf.valid),
    .mf_pair      (mf.pair),
    .scaled_valid (scaled.valid),
    .gate_valid   (gate.valid),
    .need_valid   (need.valid),
    .need_consumed(need.consumed),
    .need_count   (need.need)
);
