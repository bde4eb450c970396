// =============================================================================
// tqm_rcv_chk.sv : recovery block latency and range assertions
// =============================================================================

module tqm_car_fd_chk
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input logic      out_valid,
    input fd_state_t state_out,
    input logic      fd_lock
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_latency :
  assert property (in_valid |-> ##LFd out_valid);
  a_only :
  assert property (out_valid |-> $past(in_valid, LFd));
  a_known :
  assert property (out_valid |-> !$isunknown({state_out, fd_lock}));
  a_count :
  assert property (out_valid |-> state_out.count <= FdCountW'(FdLockRun));
  a_shift :
  assert property (out_valid |-> state_out.shift >= FdShiftW'(FdNormBase));
  a_lock :
  assert property (out_valid && fd_lock |-> state_out.count == FdCountW'(FdLockRun));

endmodule

module tqm_car_sweep_chk
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        out_valid,
    input logic signed [PhaseAccW-1:0] sweep_off,
    input logic                        expired,
    input sup_state_e                  sup_state
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_latency :
  assert property (in_valid |-> ##LSweep out_valid);
  a_only :
  assert property (out_valid |-> $past(in_valid, LSweep));
  a_known :
  assert property (out_valid |-> !$isunknown({sweep_off, expired}));
  a_expired_acquire :
  assert property (out_valid && expired |-> $past(sup_state, LSweep) == SUP_ACQUIRE);

endmodule

module tqm_car_jump_chk
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        out_valid,
    input jump_state_t state_out,
    input logic        phase_jump,
    input logic        phase_dir,
    input logic        phase_dir_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_latency :
  assert property (in_valid |-> ##LJump out_valid);
  a_only :
  assert property (out_valid |-> $past(in_valid, LJump));
  a_known :
  assert property (out_valid |-> !$isunknown({state_out, phase_jump, phase_dir, phase_dir_valid}));
  a_dir :
  assert property (out_valid && phase_dir |-> phase_dir_valid);
  a_dir_valid :
  assert property (out_valid && phase_dir_valid |-> phase_jump);
  a_up_valid :
  assert property (out_valid && state_out.up |-> state_out.valid);
  a_hold :
  assert property (out_valid && phase_jump |-> state_out.hold == JumpHoldW'(JumpHoldOff));
  a_watch :
  assert property (out_valid |-> state_out.watch <= JumpWatchW'(JumpWatch));
  a_fill :
  assert property (out_valid |-> state_out.fill <= JumpFillW'(JumpArm));

endmodule

bind tqm_car_fd tqm_car_fd_chk u_fd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid),
    .state_out(state_out),
    .fd_lock  (fd_lock)
);

bind tqm_car_sweep tqm_car_sweep_chk u_sweep_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid),
    .sweep_off(sweep_off),
    .expired  (expired),
    .sup_state(sup_state)
);

bind tqm_car_jump tqm_car_jump_chk u_jump_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .out_valid      (out_valid),
    .state_out      (state_out),
    .phase_jump     (phase_jump),
    .phase_dir      (phase_dir),
    .phase_dir_valid(phase_dir_valid)
);
