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
    input  qam_e                    qam,
    input  logic                    clear,
    input  logic                    hold,
    output logic                    out_valid,
    output jump_state_t             state_out,
    output logic                    phase_jump,
    output logic                    phase_dir,
    output logic                    phase_dir_valid
);

  localparam int unsigned WideW = DataW + 1;
  localparam int unsigned MagDiffW = JumpMagW + 1;
  localparam int unsigned TurnDiffW = JumpTurnW + 1;
  localparam int unsigned PairW = JumpEnergyW + 1;
  localparam int unsigned Ranks = JumpTaps * (JumpTaps - 1) / 2;
  localparam int unsigned FactorDigits = (JumpFactorW + 2) / 2;
  localparam logic signed [WideW-1:0] NarrowMax = (1 <<< (JumpW - 1)) - 1;
  localparam logic signed [WideW-1:0] NarrowMin = -(1 <<< (JumpW - 1));
  localparam logic signed [WideW-1:0] NarrowRound = 1 <<< (JumpNarrow - 1);

  typedef logic [JumpW-1:0] magnitude_t;
  typedef logic [JumpTaps-1:0][JumpEnergyW-1:0] energies_t;
  typedef logic signed [JumpTaps-1:0][JumpW-1:0] turns_t;
  typedef logic [FactorDigits-1:0][2:0] factor_digits_t;

  function automatic logic signed [JumpW-1:0] narrow(input logic signed [DataW-1:0] value);
    logic signed [WideW-1:0] rounded;
    rounded = (WideW'(value) + NarrowRound) >>> JumpNarrow;
    if (rounded > NarrowMax) return JumpW'(NarrowMax);
    if (rounded < NarrowMin) return JumpW'(NarrowMin);
    return JumpW'(rounded);
  endfunction

  // -2^11 gives 2^11, which still fits the unsigned word
  function automatic magnitude_t magnitude(input logic signed [JumpW-1:0] value);
    return value[JumpW-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  // Rank flag of entries i < j in a row of JumpTaps * (JumpTaps - 1) / 2
  function automatic int unsigned rank_index(input int unsigned i, input int unsigned j);
    return i * (2 * JumpTaps - i - 1) / 2 + (j - i - 1);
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
  // Stage 1: narrowed phase error, leaving symbol, partial sums
  // ---------------------------------------------------------------------------
  logic signed [      JumpW-1:0] newest1_q;
  logic                          dir_qam1_q;
  logic        [JumpFactorW-1:0] factor1_q;
  logic        [      PairW-1:0] pair01_1_q;
  logic        [      PairW-1:0] pair23_1_q;
  logic signed [   MagDiffW-1:0] magdiff1_q;
  magnitude_t                    last1_q;
  logic signed [   MagDiffW-1:0] magdiff;
  logic        [JumpEnergyW-1:0] leaving;

  assign leaving = state_in.u[JumpTaps-1];
  assign magdiff = $signed({1'b0, leaving, JumpMagShift'(0)}) - $signed({1'b0, state_in.mag});

  always_ff @(posedge clk) begin
    newest1_q  <= narrow(pd);
    dir_qam1_q <= jump_dir_qam(qam);
    factor1_q  <= jump_factor(qam);
    pair01_1_q <= PairW'(state_in.u[0]) + PairW'(state_in.u[1]);
    pair23_1_q <= PairW'(state_in.u[2]) + PairW'(state_in.u[3]);
    magdiff1_q <= magdiff;
    last1_q    <= magnitude(state_in.x[JumpTaps-1]);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: means, window ranks, energy sums
  // ---------------------------------------------------------------------------
  energies_t                        window2;
  logic           [      Ranks-1:0] above2_q;
  logic           [   JumpTaps-1:0] small2_q;
  logic           [   JumpSumW-1:0] quad2_q;
  logic           [      PairW-1:0] tail2_q;
  logic           [   JumpMagW-1:0] mag2_q;
  logic signed    [  TurnDiffW-1:0] turndiff2_q;
  logic signed    [      JumpW-1:0] newest2_q;
  logic           [JumpEnergyW-1:0] energy2_q;
  logic                             dir_qam2_q;
  factor_digits_t                   factor_digits;
  factor_digits_t                   factor_digits2_q;

  assign window2 = energies_t'({state_q[1].u[JumpTaps-2:0], energy_q});

  tqm_booth #(
      .Width(JumpFactorW + 1)
  ) u_factor_digits (
      .value ({1'b0, factor1_q}),
      .negate(1'b0),
      .digits(factor_digits)
  );

  always_ff @(posedge clk) factor_digits2_q <= factor_digits;

  // Entry i ranks above entry j > i unless j holds more energy
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < JumpTaps; i++) begin
      for (int unsigned j = i + 1; j < JumpTaps; j++) begin
        above2_q[rank_index(i, j)] <= window2[i] >= window2[j];
      end
      small2_q[i] <= window2[i] < JumpEnergyW'(JumpCell);
    end
  end

  always_ff @(posedge clk) begin
    quad2_q     <= JumpSumW'(pair01_1_q) + JumpSumW'(pair23_1_q);
    tail2_q     <= PairW'(state_q[1].u[JumpTaps-2]) + PairW'(energy_q);
    mag2_q      <= JumpMagW'($signed({1'b0, state_q[1].mag}) + (magdiff1_q >>> JumpMagShift));
    turndiff2_q <= $signed({1'b0, last1_q, JumpMagShift'(0)}) - $signed({1'b0, state_q[1].turn});
    newest2_q   <= newest1_q;
    energy2_q   <= energy_q;
    dir_qam2_q  <= dir_qam1_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: window energy, limits, the two largest entries
  // ---------------------------------------------------------------------------
  turns_t                                     turns3;
  energies_t                                  window3;
  logic       [   JumpTaps-1:0][JumpTaps-1:0] beats3;
  logic       [   JumpTaps-1:0]               first3;
  logic       [   JumpTaps-1:0]               second3;
  logic       [JumpEnergyW-1:0]               top3;
  logic       [JumpEnergyW-1:0]               next3;
  logic       [JumpEnergyW-1:0]               top3_q;
  logic       [JumpEnergyW-1:0]               next3_q;
  logic                                       cell3_q;
  logic       [ JumpLimitW-1:0]               limit3_sum;
  logic       [ JumpLimitW-1:0]               limit3_carry;
  logic       [   JumpTaps-2:0]               adjacent3_q;
  magnitude_t [   JumpTaps-1:0]               size3_q;
  turns_t                                     turns3_q;
  logic       [   JumpSumW-1:0]               sum3_q;
  logic       [ JumpLimitW-1:0]               limit3_sum_q;
  logic       [ JumpLimitW-1:0]               limit3_carry_q;
  logic       [  JumpTurnW-1:0]               turn3_q;
  logic       [   JumpMagW-1:0]               mag3_q;
  logic       [JumpEnergyW-1:0]               energy3_q;
  logic                                       dir_qam3_q;

  assign turns3  = turns_t'({state_q[2].x[JumpTaps-2:0], newest2_q});
  assign window3 = energies_t'({state_q[2].u[JumpTaps-2:0], energy2_q});

  // Threshold K M' of the constellation, kept in carry-save form
  tqm_mul_cs #(
      .XW    (JumpMagW + 1),
      .Digits(FactorDigits),
      .Width (JumpLimitW)
  ) u_limit_mul (
      .x     ({1'b0, mag2_q}),
      .digits(factor_digits2_q),
      .sum   (limit3_sum),
      .carry (limit3_carry)
  );

  // Two largest entries, each as a one-hot index and its energy
  always_comb begin
    for (int unsigned i = 0; i < JumpTaps; i++) begin
      beats3[i][i] = 1'b0;
      for (int unsigned j = i + 1; j < JumpTaps; j++) begin
        beats3[i][j] = above2_q[rank_index(i, j)];
        beats3[j][i] = !above2_q[rank_index(i, j)];
      end
    end
    top3  = '0;
    next3 = '0;
    for (int unsigned i = 0; i < JumpTaps; i++) begin
      first3[i]  = $countones(beats3[i]) == JumpTaps - 1;
      second3[i] = $countones(beats3[i]) == JumpTaps - 2;
      top3       = top3 | (first3[i] ? window3[i] : '0);
      next3      = next3 | (second3[i] ? window3[i] : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < JumpTaps - 1; k++) begin
      adjacent3_q[k] <= first3[k] && second3[k+1] || second3[k] && first3[k+1];
    end
    for (int unsigned i = 0; i < JumpTaps; i++) size3_q[i] <= magnitude(turns3[i]);
    top3_q         <= top3;
    next3_q        <= next3;
    cell3_q        <= |(first3 & small2_q);
    turns3_q       <= turns3;
    sum3_q         <= quad2_q + JumpSumW'(tail2_q);
    limit3_sum_q   <= limit3_sum;
    limit3_carry_q <= limit3_carry;
    turn3_q        <= JumpTurnW'($signed({1'b0, state_q[2].turn}) + (turndiff2_q >>> JumpMagShift));
    mag3_q         <= mag2_q;
    energy3_q      <= energy2_q;
    dir_qam3_q     <= dir_qam2_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: threshold, turn pair and direction
  // ---------------------------------------------------------------------------
  localparam int unsigned TurnLimitW = JumpTurnW + 2;
  localparam int unsigned ShareW = JumpSumW + 2;

  typedef logic [ShareW-1:0] share_t;
  typedef logic [JumpLimitW-1:0] limit_t;

  logic        [   JumpTaps-1:0] large4;
  logic                          floor4;
  logic                          over4;
  limit_t                        over_sum;
  limit_t                        over_carry;
  limit_t                        over_rest;
  share_t                        share_sum;
  share_t                        share_carry;
  share_t                        share_rest;
  logic                          share4;
  logic        [  JumpFillW-1:0] fill4;
  logic        [   JumpTaps-2:0] pair4;
  logic        [   JumpTaps-2:0] up4;
  logic                          over4_q;
  logic                          pair4_q;
  logic                          up4_q;
  logic                          larger4_q;
  logic        [  JumpFillW-1:0] fill4_q;
  logic        [   JumpSumW-1:0] sum4_q;
  logic        [  JumpTurnW-1:0] turn4_q;
  logic        [   JumpMagW-1:0] mag4_q;
  logic signed [      JumpW-1:0] newest4_q;
  logic        [JumpEnergyW-1:0] energy4_q;

  // The pair must hold two thirds of the window, 3 (w[i0] + w[i1]) > 2 S, so
  // 3 (w[i0] + w[i1]) - 2 S - 1 must not be negative.
  tqm_csa #(
      .Width(ShareW),
      .Terms(5)
  ) u_share_csa (
      .terms({
        share_t'(top3_q),
        share_t'(next3_q),
        share_t'({top3_q, 1'b0}),
        share_t'({next3_q, 1'b0}),
        ~share_t'({sum3_q, 1'b0})
      }),
      .sum(share_sum),
      .carry(share_carry)
  );

  tqm_add_split #(
      .Width(ShareW)
  ) u_share_add (
      .a       (share_sum),
      .b       (share_carry),
      .carry_in(1'b0),
      .sum     (share_rest)
  );

  assign share4 = !share_rest[ShareW-1];
  // 256 S > K M' when 256 S - K M' - 1 is not negative, which the signed
  // word holds exactly because K M' stays below 2^33.
  tqm_csa #(
      .Width(JumpLimitW),
      .Terms(3)
  ) u_over_csa (
      .terms({limit_t'({sum3_q, JumpMagShift'(0)}), ~limit3_sum_q, ~limit3_carry_q}),
      .sum  (over_sum),
      .carry(over_carry)
  );

  tqm_add_split #(
      .Width(JumpLimitW)
  ) u_over_add (
      .a       (over_sum),
      .b       (over_carry),
      .carry_in(1'b1),
      .sum     (over_rest)
  );

  assign floor4 = sum3_q > JumpSumW'(JumpFloor);
  assign over4  = floor4 && !over_rest[JumpLimitW-1];
  assign fill4  = state_q[3].fill == JumpFillW'(JumpArm) ? state_q[3].fill : state_q[3].fill + 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < JumpTaps; i++) begin
      large4[i] = TurnLimitW'({size3_q[i], JumpMagShift'(0)})
          > TurnLimitW'(turn3_q) * TurnLimitW'(JumpTurnFactor);
    end
    for (int unsigned k = 0; k < JumpTaps - 1; k++) begin
      pair4[k] = adjacent3_q[k] && large4[k] && large4[k+1]
          && turns3_q[k][JumpW-1] != turns3_q[k+1][JumpW-1];
      up4[k] = pair4[k] && !turns3_q[k+1][JumpW-1];
    end
  end

  always_ff @(posedge clk) begin
    over4_q   <= over4;
    pair4_q   <= dir_qam3_q && cell3_q && share4 && |pair4;
    up4_q     <= dir_qam3_q && cell3_q && share4 && |up4;
    larger4_q <= sum3_q > state_q[3].peak;
    fill4_q   <= fill4;
    sum4_q    <= sum3_q;
    turn4_q   <= turn3_q;
    mag4_q    <= mag3_q;
    newest4_q <= turns3_q[0];
    energy4_q <= energy3_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: watch for the largest energy, report, next state
  // ---------------------------------------------------------------------------
  jump_state_t next;
  logic        start;
  logic        found;

  assign start = state_q[4].watch == '0 && state_q[4].hold == '0
      && fill4_q == JumpFillW'(JumpArm) && over4_q;
  assign found = state_q[4].watch == JumpWatchW'(1);

  always_comb begin
    next      = state_q[4];
    next.x    = turns_t'({state_q[4].x[JumpTaps-2:0], newest4_q});
    next.u    = energies_t'({state_q[4].u[JumpTaps-2:0], energy4_q});
    next.mag  = mag4_q;
    next.turn = turn4_q;
    next.fill = fill4_q;
    if (start) begin
      next.watch = JumpWatchW'(JumpWatch);
      next.peak  = sum4_q;
      next.up    = up4_q;
      next.valid = pair4_q;
    end else if (state_q[4].watch != '0) begin
      next.watch = state_q[4].watch - 1'b1;
      if (larger4_q) begin
        next.peak  = sum4_q;
        next.up    = up4_q;
        next.valid = pair4_q;
      end
    end
    if (found) next.hold = JumpHoldW'(JumpHoldOff);
    else if (state_q[4].hold != '0) next.hold = state_q[4].hold - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (clear_q[LJump-1]) begin
      state_out       <= '0;
      phase_jump      <= 1'b0;
      phase_dir       <= 1'b0;
      phase_dir_valid <= 1'b0;
    end else if (hold_q[LJump-1]) begin
      state_out       <= state_q[LJump-1];
      phase_jump      <= 1'b0;
      phase_dir       <= 1'b0;
      phase_dir_valid <= 1'b0;
    end else begin
      state_out       <= next;
      phase_jump      <= found;
      phase_dir       <= found && next.up;
      phase_dir_valid <= found && next.valid;
    end
  end

  assign out_valid = valid_q[LJump];

endmodule
