// =============================================================================
// tqm_car_jump.sv : 90-degree phase-jump correlator
// =============================================================================

module tqm_car_jump
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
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

  localparam int unsigned CorrW = JumpCorrW;
  localparam int unsigned MagDiffW = JumpMagW + 2;

  // ---------------------------------------------------------------------------
  // Control pipe
  // ---------------------------------------------------------------------------
  logic [LJump:1] valid_q;
  logic [LJump-1:1] clear_q;
  logic [LJump-1:1] hold_q;
  jump_state_t    state_q[1:LJump];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LJump-1:1], in_valid};
  end

  always_ff @(posedge clk) begin
    clear_q    <= {clear_q[LJump-2:1], clear};
    hold_q     <= {hold_q[LJump-2:1], hold};
    state_q[1] <= state_in;
    for (int stage = 2; stage <= LJump; stage++) state_q[stage] <= state_q[stage-1];
  end

  // ---------------------------------------------------------------------------
  // Stage 1: narrowed error, older half, magnitude error
  // ---------------------------------------------------------------------------
  logic signed [   JumpW-1:0] newest1_q;
  logic signed [JumpSumW-1:0] sold1_q;
  logic signed [MagDiffW-1:0] magdiff1_q;
  logic signed [     DataW:0] rounded;
  logic signed [   JumpW-1:0] middle_in;
  logic signed [   JumpW-1:0] oldest_in;
  logic        [   JumpW-1:0] oldest_abs;

  assign rounded    = ((DataW + 1)'(pd) + (DataW + 1)'(2)) >>> JumpNarrow;
  assign middle_in  = $signed(state_in.x[JumpHalf-1]);
  assign oldest_in  = $signed(state_in.x[JumpLen-1]);
  assign oldest_abs = oldest_in < 0 ? -oldest_in : oldest_in;

  always_ff @(posedge clk) begin
    if (rounded > (DataW + 1)'(2047)) newest1_q <= 12'sh7ff;
    else if (rounded < -(DataW + 1)'(2048)) newest1_q <= 12'sh800;
    else newest1_q <= JumpW'(rounded);
    sold1_q    <= state_in.sold + JumpSumW'(middle_in) - JumpSumW'(oldest_in);
    magdiff1_q <= $signed({2'b00, oldest_abs, 4'b0000}) - $signed({2'b00, state_in.mag});
  end

  // ---------------------------------------------------------------------------
  // Stage 2: newer half, magnitude update
  // ---------------------------------------------------------------------------
  logic signed [JumpSumW-1:0] snew2_q;
  logic signed [JumpSumW-1:0] sold2_q;
  logic        [JumpMagW-1:0] mag2_q;
  logic signed [   JumpW-1:0] newest2_q;

  always_ff @(posedge clk) begin
    snew2_q <= state_q[1].snew + JumpSumW'(newest1_q) - JumpSumW'($signed(
        state_q[1].x[JumpHalf-1]
    ));
    sold2_q <= sold1_q;
    mag2_q <= JumpMagW'($signed({2'b00, state_q[1].mag}) + (magdiff1_q >>> JumpMagShift));
    newest2_q <= newest1_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: correlation and threshold
  // ---------------------------------------------------------------------------
  logic signed [   CorrW-1:0] corr3_q;
  logic        [   CorrW-1:0] corr_abs3_q;
  logic        [   CorrW-1:0] peak_abs3_q;
  logic signed [   CorrW+1:0] limit3_q;
  logic signed [JumpSumW-1:0] snew3_q;
  logic signed [JumpSumW-1:0] sold3_q;
  logic        [JumpMagW-1:0] mag3_q;
  logic signed [   JumpW-1:0] newest3_q;

  always_ff @(posedge clk) begin
    corr3_q <= CorrW'(sold2_q) - CorrW'(snew2_q);
    if (sold2_q < snew2_q) corr_abs3_q <= CorrW'(snew2_q) - CorrW'(sold2_q);
    else corr_abs3_q <= CorrW'(sold2_q) - CorrW'(snew2_q);
    if (state_q[2].peak < 0) peak_abs3_q <= -state_q[2].peak;
    else peak_abs3_q <= state_q[2].peak;
    if ({mag2_q, 1'b0} > (JumpMagW + 1)'(JumpFloor)) limit3_q <= $signed({2'b00, mag2_q, 1'b0});
    else limit3_q <= (CorrW + 2)'(JumpFloor);
    snew3_q   <= snew2_q;
    sold3_q   <= sold2_q;
    mag3_q    <= mag2_q;
    newest3_q <= newest2_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: watch for the peak, report, next state
  // ---------------------------------------------------------------------------
  jump_state_t next;
  logic        start;
  logic        larger;
  logic        found;

  assign start = state_q[3].watch == '0 && state_q[3].hold == '0
      && state_q[3].fill >= JumpCountW'(JumpArm - 1)
      && $signed(
      {2'b00, corr_abs3_q}
  ) > limit3_q;
  assign larger = corr_abs3_q > peak_abs3_q;
  assign found = state_q[3].watch == JumpWatchW'(1);

  always_comb begin
    next      = state_q[3];
    next.x[0] = newest3_q;
    for (int i = 1; i < JumpLen; i++) next.x[i] = state_q[3].x[i-1];
    next.snew = snew3_q;
    next.sold = sold3_q;
    next.mag  = mag3_q;
    if (start) begin
      next.watch = JumpWatchW'(JumpWatch);
      next.peak  = corr3_q;
    end else if (state_q[3].watch != '0) begin
      next.watch = state_q[3].watch - 1'b1;
      if (larger) next.peak = corr3_q;
    end
    if (found) next.hold = JumpCountW'(JumpHoldOff);
    else if (state_q[3].hold != '0) next.hold = state_q[3].hold - 1'b1;
    if (state_q[3].fill < JumpCountW'(JumpArm)) next.fill = state_q[3].fill + 1'b1;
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
      phase_dir  <= found && next.peak > 0;
    end
  end

  assign out_valid = valid_q[LJump];

endmodule
