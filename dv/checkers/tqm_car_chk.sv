// =============================================================================
// tqm_car_chk.sv : carrier loop timing and output assertions
// =============================================================================

module tqm_car_chk
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
  import tqm_car_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic       [   PhaseW-1:0] phase_q,
    input logic                       slot_valid,
    input logic                       rd_valid,
    input logic                       gate_valid,
    input logic                       eq_valid,
    input logic                       slc_valid,
    input logic                       y_valid,
    input cplx_t                      y_data,
    input logic                       err_valid,
    input cplx_t                      err_ffe,
    input logic                       wr_valid,
    input logic       [  CarCtxW-1:0] wr_data,
    input sup_state_e                 wr_state,
    input logic                       coarse_valid,
    input logic       [PhaseAccW-1:0] coarse_freq,
    input logic                       sweep_valid,
    input logic                       fd_valid,
    input logic                       jump_valid
);

  localparam int unsigned TSweepDone = TGate + 1 + LSweep;
  localparam int unsigned TFdDone = TY + LFd;
  localparam int unsigned TJumpDone = TSlc + 2 + LJump;

  // Recovery results must be ready by the stage that takes them
  initial begin
    if (TSweepDone >= TCoarse) $error("sweep offset after TCoarse");
    if (TFdDone > TCarWr || TJumpDone > TCarWr) $error("detector state after TCarWr");
  end

  logic seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) seen_q <= 1'b0;
    else if (slot_valid) seen_q <= 1'b1;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slot spacing and phase
  a_slot_spacing :
  assert property (slot_valid |=> !slot_valid [* SlotCycles - 1]);
  a_slot_phase :
  assert property (slot_valid && seen_q |-> phase_q == '0);

  // Inputs at their cycles
  a_rd_valid :
  assert property (slot_valid |-> ##(TCarRd+1) rd_valid);
  a_gate_valid :
  assert property (slot_valid |-> ##TGate gate_valid);
  a_eq_valid :
  assert property (slot_valid |-> ##TEqOut eq_valid);
  a_slc_valid :
  assert property (slot_valid |-> ##TSlc slc_valid);

  // Outputs exactly at their cycles
  a_y_valid :
  assert property (slot_valid |-> ##TY y_valid);
  a_y_only :
  assert property (y_valid |-> $past(slot_valid, TY));
  a_err_valid :
  assert property (slot_valid |-> ##TErr err_valid);
  a_err_only :
  assert property (err_valid |-> $past(slot_valid, TErr));
  a_wr_valid :
  assert property (slot_valid |-> ##TCarWr wr_valid);
  a_wr_only :
  assert property (wr_valid |-> $past(slot_valid, TCarWr));
  a_coarse_valid :
  assert property (slot_valid |-> ##TCoarse coarse_valid);
  a_coarse_only :
  assert property (coarse_valid |-> $past(slot_valid, TCoarse));

  // Recovery blocks at their cycles
  a_sweep_valid :
  assert property (slot_valid |-> ##TSweepDone sweep_valid);
  a_sweep_only :
  assert property (sweep_valid |-> $past(slot_valid, TSweepDone));
  a_fd_valid :
  assert property (slot_valid |-> ##TFdDone fd_valid);
  a_fd_only :
  assert property (fd_valid |-> $past(slot_valid, TFdDone));
  a_jump_valid :
  assert property (slot_valid |-> ##TJumpDone jump_valid);
  a_jump_only :
  assert property (jump_valid |-> $past(slot_valid, TJumpDone));

  // Known data
  a_y_known :
  assert property (y_valid |-> !$isunknown(y_data));
  a_err_known :
  assert property (err_valid |-> !$isunknown(err_ffe));
  a_wr_known :
  assert property (wr_valid |-> !$isunknown(wr_data));
  a_coarse_known :
  assert property (coarse_valid |-> !$isunknown(coarse_freq));

  // The slope and its averages live only in LOCKED and WARM
  car_ctx_t wr_ctx;

  assign wr_ctx = car_ctx_t'(wr_data);

  a_slope_cleared :
  assert property (wr_valid && !(wr_state inside {SUP_LOCKED, SUP_WARM}) |-> wr_ctx.slope == '0);
  a_slope_avg_cleared :
  assert property (wr_valid && !(wr_state inside {SUP_LOCKED, SUP_WARM})
                   |-> wr_ctx.slope_avg1 == '0 && wr_ctx.slope_avg2 == '0);

  // The jump detector lives only in LOCKED, and a direction is always valid
  a_jump_cleared :
  assert property (wr_valid && wr_state != SUP_LOCKED
                   |-> wr_ctx.jump == '0 && !wr_ctx.jump_seen && !wr_ctx.jump_valid);
  a_jump_dir_valid :
  assert property (wr_valid && wr_ctx.jump_dir |-> wr_ctx.jump_valid);

endmodule

bind tqm_car tqm_car_chk u_car_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase_q     (phase_q),
    .slot_valid  (slot.valid),
    .rd_valid    (seg.rd_valid),
    .gate_valid  (gate.valid),
    .eq_valid    (eqout.valid),
    .slc_valid   (slc.valid),
    .y_valid     (y.valid),
    .y_data      (y.data),
    .err_valid   (err.valid),
    .err_ffe     (err.ffe),
    .wr_valid    (seg.wr_valid),
    .wr_data     (seg.wr_data),
    .wr_state    (stage_q[SWr].state),
    .coarse_valid(coarse.valid),
    .coarse_freq (coarse.freq),
    .sweep_valid (sweep_valid),
    .fd_valid    (fd_valid),
    .jump_valid  (jump_valid)
);
