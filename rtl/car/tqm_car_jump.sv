// =============================================================================
// tqm_car_jump.sv : 90-degree phase-jump detector
// =============================================================================

module tqm_car_jump
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    err_valid,
    input  cplx_t                   err,
    input  logic                    in_valid,
    input  jump_state_t             state_in,
    input  logic signed [DataW-1:0] pd,
    input  logic                    clear,
    input  logic                    hold,
    output logic                    out_valid,
    output jump_state_t             state_out,
    output logic                    phase_jump,
    output logic                    phase_dir
);

  localparam int unsigned WideW = DataW + 1;
  localparam int unsigned MagDiffW = JumpMagW + 1;
  localparam int unsigned OlderW = JumpW + 2;
  localparam logic signed [WideW-1:0] NarrowMax = (1 <<< (JumpW - 1)) - 1;
  localparam logic signed [WideW-1:0] NarrowMin = -(1 <<< (JumpW - 1));
  localparam logic signed [WideW-1:0] NarrowRound = 1 <<< (JumpNarrow - 1);

  function automatic logic signed [JumpW-1:0] narrow(input logic signed [DataW-1:0] value);
    logic signed [WideW-1:0] rounded;
    rounded = (WideW'(value) + NarrowRound) >>> JumpNarrow;
    if (rounded > NarrowMax) return JumpW'(NarrowMax);
    if (rounded < NarrowMin) return JumpW'(NarrowMin);
    return JumpW'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipe
  // ---------------------------------------------------------------------------
  logic [LJump:1] valid_q;
  logic [LJump-1:1] clear_q;
  logic [LJump-1:1] hold_q;
  jump_state_t    state_q[1:LJump-1];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LJump-1:1], in_valid};
  end

  always_ff @(posedge clk) begin
    clear_q    <= {clear_q[LJump-2:1], clear};
    hold_q     <= {hold_q[LJump-2:1], hold};
    state_q[1] <= state_in;
    for (int stage = 2; stage < LJump; stage++) state_q[stage] <= state_q[stage-1];
  end

  // ---------------------------------------------------------------------------
  // Slicer-error energy
  // ---------------------------------------------------------------------------
  // The slicer error arrives two cycles ahead of pd, so the energy of the
  // symbol is ready for stage 2.
  logic signed [      JumpW-1:0] err_i_q;
  logic signed [      JumpW-1:0] err_q_q;
  logic        [JumpSquareW-1:0] square_i_q;
  logic        [JumpSquareW-1:0] square_q_q;
  logic        [JumpEnergyW-1:0] energy_q;

  always_ff @(posedge clk) begin
    if (err_valid) begin
      err_i_q <= narrow(err.i);
      err_q_q <= narrow(err.q);
    end
    square_i_q <= JumpSquareW'(err_i_q * err_i_q);
    square_q_q <= JumpSquareW'(err_q_q * err_q_q);
    energy_q   <= JumpEnergyW'(({1'b0, square_i_q} + {1'b0, square_q_q}) >> JumpEnergyShift);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: narrowed phase error, partial sums, average difference
  // ---------------------------------------------------------------------------
  logic signed [   JumpW-1:0] newest1_q;
  logic        [JumpSumW-1:0] pair1_q;
  logic signed [  OlderW-1:0] older1_q;
  logic signed [MagDiffW-1:0] magdiff1_q;

  always_ff @(posedge clk) begin
    newest1_q  <= narrow(pd);
    pair1_q    <= JumpSumW'(state_in.u[0]) + JumpSumW'(state_in.u[1]);
    older1_q   <= OlderW'($signed(state_in.x[3])) + OlderW'($signed(state_in.x[2]));
    magdiff1_q <= $signed({1'b0, state_in.u[3], JumpMagShift'(0)}) - $signed({1'b0, state_in.mag});
  end

  // ---------------------------------------------------------------------------
  // Stage 2: energy sum, doublet without the newest, average
  // ---------------------------------------------------------------------------
  logic        [   JumpSumW-1:0] sum2_q;
  logic signed [     OlderW-1:0] doublet2_q;
  logic        [   JumpMagW-1:0] mag2_q;
  logic signed [      JumpW-1:0] newest2_q;
  logic        [JumpEnergyW-1:0] energy2_q;

  always_ff @(posedge clk) begin
    sum2_q     <= pair1_q + JumpSumW'(state_q[1].u[2]);
    doublet2_q <= older1_q - OlderW'($signed(state_q[1].x[0]));
    mag2_q     <= JumpMagW'($signed({1'b0, state_q[1].mag}) + (magdiff1_q >>> JumpMagShift));
    newest2_q  <= newest1_q;
    energy2_q  <= energy_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: threshold and direction
  // ---------------------------------------------------------------------------
  logic        [ JumpLimitW-1:0] limit3_q;
  logic                          floor3_q;
  logic                          up3_q;
  logic        [   JumpSumW-1:0] sum3_q;
  logic        [   JumpMagW-1:0] mag3_q;
  logic signed [      JumpW-1:0] newest3_q;
  logic        [JumpEnergyW-1:0] energy3_q;

  always_ff @(posedge clk) begin
    limit3_q  <= JumpLimitW'(mag2_q) * JumpFactor;
    floor3_q  <= sum2_q > JumpSumW'(JumpFloor);
    up3_q     <= doublet2_q > OlderW'(newest2_q);
    sum3_q    <= sum2_q;
    mag3_q    <= mag2_q;
    newest3_q <= newest2_q;
    energy3_q <= energy2_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: watch for the largest energy, report, next state
  // ---------------------------------------------------------------------------
  jump_state_t                 next;
  logic        [JumpFillW-1:0] fill;
  logic                        over;
  logic                        start;
  logic                        larger;
  logic                        found;

  assign fill = state_q[3].fill == JumpFillW'(JumpArm) ? state_q[3].fill : state_q[3].fill + 1'b1;
  assign over = floor3_q && JumpLimitW'({sum3_q, JumpMagShift'(0)}) > limit3_q;
  assign start  = state_q[3].watch == '0 && state_q[3].hold == '0 && fill == JumpFillW'(JumpArm) && over;
  assign larger = sum3_q > state_q[3].peak;
  assign found = state_q[3].watch == JumpWatchW'(1);

  always_comb begin
    next      = state_q[3];
    next.x[0] = newest3_q;
    next.u[0] = energy3_q;
    for (int i = 1; i < JumpTaps; i++) begin
      next.x[i] = state_q[3].x[i-1];
      next.u[i] = state_q[3].u[i-1];
    end
    next.mag  = mag3_q;
    next.fill = fill;
    if (start) begin
      next.watch = JumpWatchW'(JumpWatch);
      next.peak  = sum3_q;
      next.up    = up3_q;
    end else if (state_q[3].watch != '0) begin
      next.watch = state_q[3].watch - 1'b1;
      if (larger) begin
        next.peak = sum3_q;
        next.up   = up3_q;
      end
    end
    if (found) next.hold = JumpHoldW'(JumpHoldOff);
    else if (state_q[3].hold != '0) next.hold = state_q[3].hold - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (clear_q[LJump-1]) begin
      state_out  <= '0;
      phase_jump <= 1'b0;
      phase_dir  <= 1'b0;
    end else if (hold_q[LJump-1]) begin
      state_out  <= state_q[3];
      phase_jump <= 1'b0;
      phase_dir  <= 1'b0;
    end else begin
      state_out  <= next;
      phase_jump <= found;
      phase_dir  <= found && next.up;
    end
  end

  assign out_valid = valid_q[LJump];

endmodule
