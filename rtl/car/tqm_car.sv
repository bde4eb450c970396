// =============================================================================
// tqm_car.sv : carrier recovery loop
// =============================================================================

module tqm_car
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
  import tqm_car_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tqm_slot_if.dst   slot,
          tqm_mode_if.car   mode,
          tqm_seg_if.unit   seg,
          tqm_eqout_if.dst  eqout,
          tqm_cplx_if.src   y,
          tqm_slc_if.dst    slc,
          tqm_err_if.src    err,
          tqm_gate_if.dst   gate,
          tqm_coarse_if.src coarse,
          tqm_met_if.car    met
);

  localparam int unsigned TLoad = TCarRd + 1;
  localparam int unsigned THold = TGate + 1;
  localparam int unsigned TDelta = THold;
  localparam int unsigned TInteg = THold + 2;
  localparam int unsigned TCoarseUp = THold + 4;
  localparam int unsigned TPhi = TEqOut - 4;
  localparam int unsigned TStep = TCarWr - 2;
  localparam int unsigned TFdTerm = TLoad + 1;
  localparam int unsigned TSweepIn = TGate + 1;
  localparam int unsigned TSweepOut = TSweepIn + LSweep;
  localparam int unsigned TBase = TInteg + 2;
  localparam int unsigned DataDigits = (DataW + 1) / 2;
  localparam int unsigned TMixRound = TCoarseUp + 1;
  localparam int unsigned TMix = TCoarseUp + 2;
  localparam int unsigned TPd = TSlc + 2;
  localparam int unsigned TCoast = TBase - 1;
  localparam int unsigned TAvgLine = THold;
  localparam int unsigned TAvgStart = TDelta + 1;
  localparam int unsigned TAvgLead = TBase + 1;
  localparam int unsigned TBaseFrom = TBase - 1;

  localparam int unsigned SLoad = stage_at(TLoad);
  localparam int unsigned SFdTerm = stage_at(TFdTerm);
  localparam int unsigned SSweepIn = stage_at(TSweepIn);
  localparam int unsigned SSweepOut = stage_at(TSweepOut);
  localparam int unsigned SBase = stage_at(TBase);
  localparam int unsigned SCoast = stage_at(TCoast);
  localparam int unsigned SAvgLine = stage_at(TAvgLine);
  localparam int unsigned SAvgStart = stage_at(TAvgStart);
  localparam int unsigned SAvgLead = stage_at(TAvgLead);
  localparam int unsigned SBaseFrom = stage_at(TBaseFrom);
  localparam int unsigned SMixRound = stage_at(TMixRound);
  localparam int unsigned SMix = stage_at(TMix);
  localparam int unsigned SPd = stage_at(TPd);
  localparam int unsigned SHold = stage_at(THold);
  localparam int unsigned SInteg = stage_at(TInteg);
  localparam int unsigned SCoarseUp = stage_at(TCoarseUp);
  localparam int unsigned SPhi = stage_at(TPhi);
  localparam int unsigned SY = stage_at(TY);
  localparam int unsigned SSlc = stage_at(TSlc);
  localparam int unsigned SMet = stage_at(TMet);
  localparam int unsigned SErr = stage_at(TErr);
  localparam int unsigned SWr = stage_at(TCarWr);
  localparam int unsigned SCoarse = stage_at(TCoarse);

  localparam int unsigned MulW = FreqW / 2;
  localparam int unsigned NormGainW = tqm_rcv_pkg::FdGainW;
  localparam int unsigned OffProdW = MulW + RateW;
  localparam int unsigned OffRound = 1 << (MulW - 1);
  localparam logic signed [CoarseW-1:0] MixRound = 1 << (CoarseFracW - 1);
  localparam logic signed [FdFreqW-1:0] FdErrMax = (1 << (FdErrW - 1)) - 1;
  localparam logic signed [FdFreqW-1:0] FdErrMin = -(1 << (FdErrW - 1));
  localparam logic signed [SlopeW-1:0] SlopeMax = (1 << (SlopeW - 1)) - 1;
  localparam logic signed [SlopeW-1:0] SlopeMin = -(1 << (SlopeW - 1));
  localparam int unsigned AvgTermW = FreqW + 2;
  localparam int unsigned ApartW = FreqW + 3;
  localparam int unsigned FreqAgreeShift = 19;  // coast on 2 V1 - V2 within 2^19 of I1

  typedef struct packed {
    logic                        valid;
    logic [ChW-1:0]              ch;
    sup_state_e                  state;
    cfg_sweep_t                  sweep;
    logic                        freeze;
    logic signed [FdTermW-1:0]   fd_term;
    logic signed [PhaseAccW-1:0] sweep_off;
    logic                        expired;
    logic signed [FreqW-1:0]     base;
    logic signed [AvgTermW-1:0]  avg_term;
    logic                        settled;
    logic [PhaseAccW-1:0]        mix;
    logic                        init;
    logic                        save;
    logic                        restore;
    car_mode_e                   mode;
    loop_gain_t                  gain;
    logic [ShiftW-1:0]           offload_shift;
    logic [RateW-1:0]            rate_ratio;
    qam_e                        qam;
    logic                        hold;
    car_ctx_t                    ctx;
  } car_stage_t;

  // ---------------------------------------------------------------------------
  // Slot phase
  // ---------------------------------------------------------------------------
  logic [PhaseW-1:0] phase_q;
  logic              shift;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else if (slot.valid) phase_q <= PhaseW'(1);
    else phase_q <= phase_q + PhaseW'(1);
  end

  assign shift = slot.valid || phase_q == '0;

  car_stage_t stage_q[CarStages];
  loop_gain_t slot_gain;

  assign slot_gain = loop_gain(
      slot.slot.cfg.car_gain, slot.slot.cfg.mode.qam, slot.slot.mode.car_mode, slot.slot.mode.state
  );

  function automatic logic at_cycle(input int unsigned cycle, input logic [PhaseW-1:0] phase);
    return phase == slot_phase(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Context load
  // ---------------------------------------------------------------------------
  car_ctx_t read_ctx;
  car_ctx_t load_ctx;

  assign read_ctx = car_ctx_t'(seg.rd_data);

  always_comb begin
    load_ctx = read_ctx;
    if (stage_q[SLoad].init) begin
      load_ctx = '0;
    end else if (stage_q[SLoad].restore) begin
      load_ctx.integ  = read_ctx.save_fine;
      load_ctx.coarse = read_ctx.save_coarse;
    end
  end

  // ---------------------------------------------------------------------------
  // Offload arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned Digits = RateW / 2 + 1;

  typedef logic [OffProdW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Frequency offload
  // ---------------------------------------------------------------------------
  logic                          freeze_q;
  logic                          hold;
  logic signed [      FreqW-1:0] delta_q;
  logic signed [      FreqW-1:0] integ1_q;
  digits_t                       rate_digits;
  digits_t                       rate_digits_q;
  pair_t                         mul_hi_q;
  pair_t                         mul_lo_q;
  logic signed [   OffProdW-1:0] mul_hi2_q;
  logic        [OffProdW-MulW:0] lo_rnd_q;
  logic signed [    CoarseW-1:0] conv_q;
  pair_t                         mul_hi;
  pair_t                         mul_lo;
  pair_t                         lo_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                         lo_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                         integ1;
  word_t                         mul_hi2;
  word_t                         conv;

  assign hold = freeze_q || !(stage_q[SHold].mode inside {CAR_FD, CAR_DD});

  // Offload products modulo 2^32, the unsigned ratio with a zero sign bit,
  // recoded beside the shift of the integrator
  tqm_booth #(
      .Width(RateW + 1)
  ) u_rate_digits (
      .value ({1'b0, stage_q[SHold].rate_ratio}),
      .negate(1'b0),
      .digits(rate_digits)
  );

  tqm_mul_cs #(
      .XW    (MulW + 1),
      .Digits(Digits),
      .Width (OffProdW)
  ) u_mul_hi (
      .x     ({delta_q[FreqW-1], delta_q[FreqW-1:MulW]}),
      .digits(rate_digits_q),
      .sum   (mul_hi.sum),
      .carry (mul_hi.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW + 1),
      .Digits(Digits),
      .Width (OffProdW)
  ) u_mul_lo (
      .x     ({1'b0, delta_q[MulW-1:0]}),
      .digits(rate_digits_q),
      .sum   (mul_lo.sum),
      .carry (mul_lo.carry)
  );

  // The low product stays below 2^32 - 2^17, so adding the rounding constant
  // modulo 2^32 never loses the carry out of bit 31.
  tqm_csa #(
      .Width(OffProdW),
      .Terms(3)
  ) u_lo_csa (
      .terms({mul_lo_q, word_t'(OffRound)}),
      .sum  (lo_pair.sum),
      .carry(lo_pair.carry)
  );

  tqm_add_split #(
      .Width(OffProdW)
  ) u_lo_add (
      .a       (lo_pair.sum),
      .b       (lo_pair.carry),
      .carry_in(1'b0),
      .sum     (lo_sum)
  );

  // Integrator less the offloaded part, and the two halves of the product
  tqm_add_split #(
      .Width(OffProdW)
  ) u_integ1_add (
      .a       (word_t'(stage_q[SHold].ctx.integ)),
      .b       (word_t'(~delta_q)),
      .carry_in(1'b1),
      .sum     (integ1)
  );

  tqm_add_split #(
      .Width(OffProdW)
  ) u_mul_hi_add (
      .a       (mul_hi_q.sum),
      .b       (mul_hi_q.carry),
      .carry_in(1'b0),
      .sum     (mul_hi2)
  );

  tqm_add_split #(
      .Width(OffProdW)
  ) u_conv_add (
      .a       (mul_hi2_q),
      .b       (word_t'($signed({1'b0, lo_rnd_q}))),
      .carry_in(1'b0),
      .sum     (conv)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TGate, phase_q)) freeze_q <= gate.valid && gate.gate.freeze;

    if (at_cycle(TDelta, phase_q)) begin
      if (hold || stage_q[SHold].offload_shift == ShiftW'(OffloadOff)) delta_q <= '0;
      else delta_q <= stage_q[SHold].ctx.integ >>> stage_q[SHold].offload_shift;
      rate_digits_q <= rate_digits;
    end

    integ1_q <= integ1;
    mul_hi_q <= mul_hi;
    mul_lo_q <= mul_lo;

    lo_rnd_q <= {1'b0, lo_sum[OffProdW-1:MulW]};
    mul_hi2_q <= mul_hi2;

    conv_q <= conv;
  end

  // ---------------------------------------------------------------------------
  // Sweep control
  // ---------------------------------------------------------------------------
  // The sweep starts once the freeze of the slot is known, because a frozen
  // symbol keeps the dwell count.
  logic signed [PhaseAccW-1:0] sweep_off;
  logic                        sweep_valid;
  logic                        sweep_expired;

  tqm_car_sweep u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage_q[SSweepIn].valid && at_cycle(TSweepIn, phase_q)),
      .ch        (stage_q[SSweepIn].ch),
      .sup_state (stage_q[SSweepIn].state),
      .fd_lock   (stage_q[SSweepIn].ctx.fd.count == FdCountW'(FdLockRun)),
      .hold      (freeze_q),
      .sweep     (stage_q[SSweepIn].sweep),
      .rate_ratio(stage_q[SSweepIn].rate_ratio),
      .restart   (mode.restart),
      .out_valid (sweep_valid),
      .sweep_off (sweep_off),
      .expired   (sweep_expired)
  );

  // ---------------------------------------------------------------------------
  // Integrator terms of the recovery paths
  // ---------------------------------------------------------------------------
  logic signed [   FdErrW-1:0] fd_err;
  logic                        aid;
  logic                        aid_qam;
  logic                        aid_below;
  logic                        third_order;
  logic signed [  FdTermW-1:0] fd_term;
  logic signed [    FreqW-1:0] base_term;
  logic        [PhaseAccW-1:0] mix_round_q;

  // Frequency aid from the fd state read, in ACQUIRE below the lock level
  assign aid_qam = fd_aid_shift(stage_q[SFdTerm].qam) != 0;
  assign aid_below = stage_q[SFdTerm].ctx.fd.coh < $signed(fd_level(stage_q[SFdTerm].qam));
  assign aid = aid_qam && aid_below && stage_q[SFdTerm].state == SUP_ACQUIRE
      && stage_q[SFdTerm].mode == CAR_FD;

  always_comb begin
    if (stage_q[SFdTerm].ctx.fd.freq > FdErrMax) fd_err = FdErrW'(FdErrMax);
    else if (stage_q[SFdTerm].ctx.fd.freq < FdErrMin) fd_err = FdErrW'(FdErrMin);
    else fd_err = FdErrW'(stage_q[SFdTerm].ctx.fd.freq);
  end

  assign fd_term = aid ? FdTermW'(fd_err) <<< (FdErrFrac - fd_aid_shift(stage_q[SFdTerm].qam)) : '0;

  // Coast term from the slope and its averages read: 2 A1 - A2 while it lies
  // within SlopeAgree of S, and S otherwise
  localparam int unsigned CoastW = SlopeW + 3;
  localparam logic signed [CoastW-1:0] AgreeMax = CoastW'(SlopeAgree);

  typedef logic [CoastW-1:0] coast_t;

  coast_t average_sum;
  coast_t apart_pair_sum, apart_pair_carry, apart_sum;
  logic signed [CoastW-1:0] average_q, apart_q;
  logic signed [FreqW-1:0] coast_q;

  tqm_add_split #(
      .Width(CoastW)
  ) u_average_add (
      .a       (coast_t'(CoastW'(stage_q[SCoast].ctx.slope_avg1) <<< 1)),
      .b       (~coast_t'(CoastW'(stage_q[SCoast].ctx.slope_avg2))),
      .carry_in(1'b1),
      .sum     (average_sum)
  );

  tqm_csa #(
      .Width(CoastW),
      .Terms(3)
  ) u_apart_csa (
      .terms({
        coast_t'(CoastW'(stage_q[SCoast].ctx.slope)),
        ~coast_t'(CoastW'(stage_q[SCoast].ctx.slope_avg1) <<< 1),
        coast_t'(CoastW'(stage_q[SCoast].ctx.slope_avg2))
      }),
      .sum(apart_pair_sum),
      .carry(apart_pair_carry)
  );

  tqm_add_split #(
      .Width(CoastW)
  ) u_apart_add (
      .a       (apart_pair_sum),
      .b       (apart_pair_carry),
      .carry_in(1'b1),
      .sum     (apart_sum)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TCoast - 1, phase_q)) begin
      average_q <= average_sum;
      apart_q   <= apart_sum;
    end
    if (at_cycle(TCoast, phase_q)) begin
      if (apart_q > -AgreeMax && apart_q < AgreeMax) coast_q <= FreqW'(average_q);
      else coast_q <= FreqW'(stage_q[SCoast].ctx.slope);
    end
  end

  // LOCKED and WARM feed the slope back on a CAR_DD slot and coast when held
  assign third_order = stage_q[SBase].state inside {SUP_LOCKED, SUP_WARM};

  always_comb begin
    base_term = '0;
    if (third_order && stage_q[SBase].hold) begin
      base_term = coast_q;
    end else if (third_order && stage_q[SBase].mode == CAR_DD) begin
      base_term = FreqW'(stage_q[SBase].ctx.slope);
    end else if (!stage_q[SBase].hold) begin
      base_term = FreqW'(stage_q[SBase].fd_term);
    end
  end

  // ---------------------------------------------------------------------------
  // Integrator averages, first steps
  // ---------------------------------------------------------------------------
  // 2 V1 - V2 is settled when it lies within 2^19 of I1 (I0 on a held slot),
  // and the flag goes to the stage. W1 = V1 - delta goes to the stage and
  // becomes I2 less W1 once the base is known. W2 moves towards W1 here, and a
  // held slot moves V1 and V2 by the coast term.
  localparam int unsigned LagW = FreqW + 1;
  localparam logic [LagW-1:0] FreqAvgRound = 1 << (FreqAvgShift - 1);
  localparam logic [AvgTermW-1:0] TermRound = 1 << (FreqAvgShift - 1);

  typedef logic [FreqW-1:0] freq_t;
  typedef logic [LagW-1:0] lag_t;
  typedef logic [AvgTermW-1:0] term_t;

  logic signed [AvgTermW-1:0] avg_line_q;
  logic signed [  ApartW-1:0] avg_apart_q;
  logic signed [   FreqW-1:0] avg2_lead_q;
  logic signed [    LagW-1:0] avg_gap_q;
  logic signed [   FreqW-1:0] avg2_lag_q;
  logic signed [   FreqW-1:0] avg1_coast_q;
  logic signed [   FreqW-1:0] avg2_coast_q;
  logic                       avg_coast;
  term_t                      avg_line;
  logic        [  ApartW-1:0] avg_apart;
  freq_t                      avg2_lead;
  lag_t                       gap_pair_sum;
  lag_t                       gap_pair_carry;
  lag_t                       avg_gap;
  freq_t                      avg2_lag;
  freq_t                      avg1_coast;
  freq_t                      avg2_coast;
  term_t                      avg_start;
  term_t                      lead_pair_sum;
  term_t                      lead_pair_carry;
  term_t                      avg_lead;

  tqm_add_split #(
      .Width(AvgTermW)
  ) u_avg_line_add (
      .a       (term_t'(AvgTermW'(stage_q[SAvgLine].ctx.freq_avg1)) << 1),
      .b       (~term_t'(AvgTermW'(stage_q[SAvgLine].ctx.freq_avg2))),
      .carry_in(1'b1),
      .sum     (avg_line)
  );

  tqm_add_split #(
      .Width(ApartW)
  ) u_avg_apart_add (
      .a       (ApartW'(stage_q[SAvgStart].ctx.integ)),
      .b       (~ApartW'(avg_line_q)),
      .carry_in(1'b1),
      .sum     (avg_apart)
  );

  tqm_add_split #(
      .Width(FreqW)
  ) u_avg2_lead_add (
      .a       (stage_q[SAvgStart].ctx.freq_avg2),
      .b       (~freq_t'(delta_q)),
      .carry_in(1'b1),
      .sum     (avg2_lead)
  );

  tqm_csa #(
      .Width(LagW),
      .Terms(3)
  ) u_avg_gap_csa (
      .terms({
        lag_t'(LagW'(stage_q[SAvgStart].ctx.freq_avg1)),
        ~lag_t'(LagW'(stage_q[SAvgStart].ctx.freq_avg2)),
        FreqAvgRound
      }),
      .sum(gap_pair_sum),
      .carry(gap_pair_carry)
  );

  tqm_add_split #(
      .Width(LagW)
  ) u_avg_gap_add (
      .a       (gap_pair_sum),
      .b       (gap_pair_carry),
      .carry_in(1'b1),
      .sum     (avg_gap)
  );

  tqm_add_split #(
      .Width(AvgTermW)
  ) u_avg_start_add (
      .a       (term_t'(AvgTermW'(stage_q[SAvgStart].ctx.freq_avg1))),
      .b       (~term_t'(AvgTermW'(delta_q))),
      .carry_in(1'b1),
      .sum     (avg_start)
  );

  tqm_add_split #(
      .Width(FreqW)
  ) u_avg2_lag_add (
      .a       (avg2_lead_q),
      .b       (freq_t'(avg_gap_q >>> FreqAvgShift)),
      .carry_in(1'b0),
      .sum     (avg2_lag)
  );

  tqm_add_split #(
      .Width(FreqW)
  ) u_avg1_coast_add (
      .a       (stage_q[SBase].ctx.freq_avg1),
      .b       (coast_q),
      .carry_in(1'b0),
      .sum     (avg1_coast)
  );

  tqm_add_split #(
      .Width(FreqW)
  ) u_avg2_coast_add (
      .a       (stage_q[SBase].ctx.freq_avg2),
      .b       (coast_q),
      .carry_in(1'b0),
      .sum     (avg2_coast)
  );

  // base - W1 + 512, once the base of the slot is known
  tqm_csa #(
      .Width(AvgTermW),
      .Terms(3)
  ) u_avg_lead_csa (
      .terms({term_t'(AvgTermW'(stage_q[SAvgLead].base)), ~stage_q[SAvgLead].avg_term, TermRound}),
      .sum  (lead_pair_sum),
      .carry(lead_pair_carry)
  );

  tqm_add_split #(
      .Width(AvgTermW)
  ) u_avg_lead_add (
      .a       (lead_pair_sum),
      .b       (lead_pair_carry),
      .carry_in(1'b1),
      .sum     (avg_lead)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TAvgLine, phase_q)) avg_line_q <= avg_line;
    if (at_cycle(TAvgStart, phase_q)) begin
      avg_apart_q <= avg_apart;
      avg2_lead_q <= avg2_lead;
      avg_gap_q   <= avg_gap;
    end
    if (at_cycle(TAvgStart + 1, phase_q)) avg2_lag_q <= avg2_lag;
    if (at_cycle(TBase, phase_q)) begin
      avg1_coast_q <= avg1_coast;
      avg2_coast_q <= avg2_coast;
    end
  end

  assign avg_coast = stage_q[SAvgLead].state inside {SUP_LOCKED, SUP_WARM} && stage_q[SAvgLead].hold
      && stage_q[SAvgLead].settled;

  // Loop base and coarse frequency sums. A held slot of LOCKED or WARM starts
  // from 2 V1 - V2 instead of I1, chosen a cycle ahead of the add.
  logic signed [  FreqW-1:0] base_sum;
  logic signed [  FreqW-1:0] base_from_q;
  logic signed [CoarseW-1:0] coarse_sum;

  always_ff @(posedge clk) begin
    if (at_cycle(TBaseFrom, phase_q)) begin
      if (stage_q[SBaseFrom].state inside {SUP_LOCKED, SUP_WARM} && stage_q[SBaseFrom].hold
          && stage_q[SBaseFrom].settled) begin
        base_from_q <= FreqW'(avg_line_q);
      end else begin
        base_from_q <= stage_q[SBaseFrom].ctx.integ;
      end
    end
  end

  tqm_add_split #(
      .Width(FreqW)
  ) u_base_add (
      .a       (base_from_q),
      .b       (base_term),
      .carry_in(1'b0),
      .sum     (base_sum)
  );

  tqm_add_split #(
      .Width(CoarseW)
  ) u_coarse_add (
      .a       (stage_q[SCoarseUp].ctx.coarse),
      .b       (conv_q),
      .carry_in(1'b0),
      .sum     (coarse_sum)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TMixRound, phase_q)) begin
      mix_round_q <= PhaseAccW'((stage_q[SMixRound].ctx.coarse + MixRound) >>> CoarseFracW);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot stages
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CarStages; k++) stage_q[k].valid <= 1'b0;
    end else if (shift) begin
      stage_q[0] <= '{
          valid: slot.valid,
          ch: slot.slot.ch,
          state: slot.slot.mode.state,
          sweep: slot.slot.cfg.sweep,
          freeze: 1'b0,
          fd_term: '0,
          sweep_off: '0,
          expired: 1'b0,
          base: '0,
          avg_term: '0,
          settled: 1'b0,
          mix: '0,
          init: slot.slot.init,
          save: slot.slot.save,
          restore: slot.slot.restore,
          mode: slot.slot.mode.car_mode,
          gain: slot_gain,
          offload_shift: slot.slot.cfg.adapt.offload_shift,
          rate_ratio: slot.slot.cfg.rate_ratio,
          qam: slot.slot.cfg.mode.qam,
          hold: 1'b0,
          ctx: '0
      };
      for (int k = 1; k < CarStages; k++) stage_q[k] <= stage_q[k-1];
    end else begin
      // Results that finish between two shifts are written into the stage
      // that holds their slot, so nothing else carries them.
      if (at_cycle(TLoad, phase_q)) stage_q[SLoad].ctx <= load_ctx;
      if (at_cycle(TFdTerm, phase_q)) stage_q[SFdTerm].fd_term <= fd_term;
      if (sweep_valid) begin
        stage_q[SSweepOut].sweep_off <= sweep_off;
        stage_q[SSweepOut].expired   <= sweep_expired;
      end
      if (at_cycle(THold, phase_q)) begin
        stage_q[SHold].hold   <= hold;
        stage_q[SHold].freeze <= freeze_q;
      end
      if (at_cycle(TAvgStart, phase_q)) stage_q[SAvgStart].avg_term <= avg_start;
      if (at_cycle(TAvgStart + 1, phase_q)) begin
        stage_q[SAvgStart].settled <= (avg_apart_q[ApartW-1:FreqAgreeShift] == '0)
            || (&avg_apart_q[ApartW-1:FreqAgreeShift] && |avg_apart_q[FreqAgreeShift-1:0]);
      end
      if (at_cycle(TInteg, phase_q)) stage_q[SInteg].ctx.integ <= integ1_q;
      if (at_cycle(TCoarseUp, phase_q)) begin
        stage_q[SCoarseUp].ctx.coarse <= coarse_sum;
      end
      if (at_cycle(TBase, phase_q)) stage_q[SBase].base <= base_sum;
      if (at_cycle(TAvgLead, phase_q)) begin
        stage_q[SAvgLead].avg_term <= avg_lead;
        if (avg_coast) begin
          stage_q[SAvgLead].ctx.freq_avg1 <= avg1_coast_q;
          stage_q[SAvgLead].ctx.freq_avg2 <= avg2_coast_q;
        end else begin
          stage_q[SAvgLead].ctx.freq_avg1 <= stage_q[SAvgLead].avg_term[FreqW-1:0];
          stage_q[SAvgLead].ctx.freq_avg2 <= avg2_lag_q;
        end
      end
      if (at_cycle(TMix, phase_q)) stage_q[SMix].mix <= mix_round_q + stage_q[SMix].sweep_off;
    end
  end

  // ---------------------------------------------------------------------------
  // Derotation and error rotation
  // ---------------------------------------------------------------------------
  cplx_t                       y_data;
  logic  [DataDigits-1:0][2:0] y_i_digits;
  logic  [DataDigits-1:0][2:0] y_q_digits;

  tqm_car_derot u_derot (
      .clk         (clk),
      .rst_n       (rst_n),
      .phi_valid   (at_cycle(TPhi, phase_q)),
      .phi         (stage_q[SPhi].ctx.phi),
      .eq_valid    (eqout.valid),
      .z           (eqout.ffe),
      .err_valid   (slc.valid),
      .err         (slc.res.err),
      .y_q         (y_data),
      .y_i_digits_q(y_i_digits),
      .y_q_digits_q(y_q_digits),
      .err_ffe_q   (err.ffe)
  );

  assign y.valid   = stage_q[SY].valid && at_cycle(TY, phase_q);
  assign y.data    = y_data;
  assign err.valid = stage_q[SErr].valid && at_cycle(TErr, phase_q);

  // ---------------------------------------------------------------------------
  // Phase detector and loop
  // ---------------------------------------------------------------------------
  logic signed [PdW-1:0] pd_q;
  logic signed [FreqW-1:0] integ2_q;
  logic signed [FreqW-1:0] integ_term;
  logic [PhaseAccW-1:0] phi1_q;

  tqm_car_pd u_pd (
      .clk       (clk),
      .y_valid   (y.valid),
      .y         (y_data),
      .y_i_digits(y_i_digits),
      .y_q_digits(y_q_digits),
      .dec_valid (slc.valid),
      .dec       (slc.res.dec),
      .mode      (stage_q[SSlc].mode),
      .qam       (stage_q[SSlc].qam),
      .pd_q      (pd_q)
  );

  tqm_car_loop u_loop (
      .clk         (clk),
      .pd          (pd_q),
      .gain        (stage_q[SSlc].gain),
      .step        (at_cycle(TStep, phase_q)),
      .hold        (stage_q[SWr].hold),
      .integ       (stage_q[SWr].base),
      .phi         (stage_q[SWr].ctx.phi),
      .integ_q     (integ2_q),
      .phi_q       (phi1_q),
      .integ_term_q(integ_term)
  );

  // ---------------------------------------------------------------------------
  // DCO slope
  // ---------------------------------------------------------------------------
  localparam int unsigned SlopeStepW = FreqW - SlopeShift;
  localparam int unsigned SlopeNextW = SlopeStepW + 1;

  logic signed [SlopeStepW-1:0] slope_step_q;
  logic signed [SlopeNextW-1:0] slope_next;
  logic signed [    SlopeW-1:0] slope_q;
  logic                         slope_third;

  tqm_add_split #(
      .Width(SlopeNextW)
  ) u_slope_add (
      .a       (SlopeNextW'(stage_q[SWr].ctx.slope)),
      .b       (SlopeNextW'(slope_step_q)),
      .carry_in(1'b0),
      .sum     (slope_next)
  );

  assign slope_third = stage_q[SWr].state inside {SUP_LOCKED, SUP_WARM};

  always_ff @(posedge clk) begin
    if (at_cycle(TStep, phase_q)) slope_step_q <= SlopeStepW'(integ_term >>> SlopeShift);
    if (at_cycle(TStep + 1, phase_q)) begin
      if (!slope_third) slope_q <= '0;
      else if (stage_q[SWr].hold) slope_q <= stage_q[SWr].ctx.slope;
      else if (stage_q[SWr].mode != CAR_DD) slope_q <= '0;
      else if (slope_next > SlopeNextW'(SlopeMax)) slope_q <= SlopeMax;
      else if (slope_next < SlopeNextW'(SlopeMin)) slope_q <= SlopeMin;
      else slope_q <= SlopeW'(slope_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Slope averages
  // ---------------------------------------------------------------------------
  localparam int unsigned AvgDiffW = SlopeW + 2;
  localparam int unsigned AvgStepW = AvgDiffW - SlopeAvgShift;
  localparam logic [AvgDiffW-1:0] AvgRound = 1 << (SlopeAvgShift - 1);

  typedef logic [AvgDiffW-1:0] diff_t;

  diff_t avg1_pair_sum, avg1_pair_carry, avg1_diff;
  diff_t avg2_pair_sum, avg2_pair_carry, avg2_diff;
  logic signed [AvgStepW-1:0] avg1_step_q, avg2_step_q;
  logic signed [SlopeW-1:0] avg1_next, avg2_next;
  logic signed [SlopeW-1:0] avg1_q, avg2_q;

  // A1 takes S and A2 takes A1, both as read, with rounding
  tqm_csa #(
      .Width(AvgDiffW),
      .Terms(3)
  ) u_avg1_csa (
      .terms({
        diff_t'(AvgDiffW'(stage_q[SWr].ctx.slope)),
        ~diff_t'(AvgDiffW'(stage_q[SWr].ctx.slope_avg1)),
        AvgRound
      }),
      .sum(avg1_pair_sum),
      .carry(avg1_pair_carry)
  );

  tqm_add_split #(
      .Width(AvgDiffW)
  ) u_avg1_diff (
      .a       (avg1_pair_sum),
      .b       (avg1_pair_carry),
      .carry_in(1'b1),
      .sum     (avg1_diff)
  );

  tqm_csa #(
      .Width(AvgDiffW),
      .Terms(3)
  ) u_avg2_csa (
      .terms({
        diff_t'(AvgDiffW'(stage_q[SWr].ctx.slope_avg1)),
        ~diff_t'(AvgDiffW'(stage_q[SWr].ctx.slope_avg2)),
        AvgRound
      }),
      .sum(avg2_pair_sum),
      .carry(avg2_pair_carry)
  );

  tqm_add_split #(
      .Width(AvgDiffW)
  ) u_avg2_diff (
      .a       (avg2_pair_sum),
      .b       (avg2_pair_carry),
      .carry_in(1'b1),
      .sum     (avg2_diff)
  );

  // Each average moves towards its input, so the sums stay within SlopeW.
  tqm_add_split #(
      .Width(SlopeW)
  ) u_avg1_add (
      .a       (stage_q[SWr].ctx.slope_avg1),
      .b       (SlopeW'(avg1_step_q)),
      .carry_in(1'b0),
      .sum     (avg1_next)
  );

  tqm_add_split #(
      .Width(SlopeW)
  ) u_avg2_add (
      .a       (stage_q[SWr].ctx.slope_avg2),
      .b       (SlopeW'(avg2_step_q)),
      .carry_in(1'b0),
      .sum     (avg2_next)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TStep, phase_q)) begin
      avg1_step_q <= AvgStepW'($signed(avg1_diff) >>> SlopeAvgShift);
      avg2_step_q <= AvgStepW'($signed(avg2_diff) >>> SlopeAvgShift);
    end
    if (at_cycle(TStep + 1, phase_q)) begin
      if (!slope_third) begin
        avg1_q <= '0;
        avg2_q <= '0;
      end else if (stage_q[SWr].hold) begin
        avg1_q <= stage_q[SWr].ctx.slope_avg1;
        avg2_q <= stage_q[SWr].ctx.slope_avg2;
      end else if (stage_q[SWr].mode != CAR_DD) begin
        avg1_q <= '0;
        avg2_q <= '0;
      end else begin
        avg1_q <= avg1_next;
        avg2_q <= avg2_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Integrator averages, last steps
  // ---------------------------------------------------------------------------
  // I2 - W1 is formed from the unwrapped base + k, so the wrap of I2 comes
  // back as 2^22 after the shift.
  localparam int unsigned LeadW = AvgTermW + 1;
  localparam logic [FreqW-1:0] WrapStep = 1 << (FreqW - FreqAvgShift);

  logic signed [LeadW-1:0] avg1_lead_q;
  logic        [FreqW-1:0] avg1_wrap_q;
  // Only the two top bits of the sum are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  FreqW:0] integ_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [FreqW-1:0] follow_pair_sum;
  logic        [FreqW-1:0] follow_pair_carry;
  logic        [FreqW-1:0] avg1_follow;
  logic signed [FreqW-1:0] freq_avg1_q;
  logic                    avg_keep;
  logic        [LeadW-1:0] avg1_lead;

  tqm_add_split #(
      .Width(LeadW)
  ) u_avg1_lead_add (
      .a       (LeadW'(stage_q[SWr].avg_term)),
      .b       (LeadW'(integ_term)),
      .carry_in(1'b0),
      .sum     (avg1_lead)
  );

  tqm_add_split #(
      .Width(FreqW + 1)
  ) u_integ_wide_add (
      .a       ((FreqW + 1)'(stage_q[SWr].base)),
      .b       ((FreqW + 1)'(integ_term)),
      .carry_in(1'b0),
      .sum     (integ_wide)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TStep, phase_q)) begin
      avg1_lead_q <= avg1_lead;
      case (integ_wide[FreqW:FreqW-1])
        2'b01:   avg1_wrap_q <= -WrapStep;
        2'b10:   avg1_wrap_q <= WrapStep;
        default: avg1_wrap_q <= '0;
      endcase
    end
  end

  tqm_csa #(
      .Width(FreqW),
      .Terms(3)
  ) u_avg1_follow_csa (
      .terms({stage_q[SWr].ctx.freq_avg1, FreqW'(avg1_lead_q >>> FreqAvgShift), avg1_wrap_q}),
      .sum  (follow_pair_sum),
      .carry(follow_pair_carry)
  );

  tqm_add_split #(
      .Width(FreqW)
  ) u_avg1_follow_add (
      .a       (follow_pair_sum),
      .b       (follow_pair_carry),
      .carry_in(1'b0),
      .sum     (avg1_follow)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TStep + 1, phase_q)) begin
      if (slope_third && !stage_q[SWr].hold && stage_q[SWr].mode == CAR_DD) begin
        freq_avg1_q <= avg1_follow;
      end else begin
        freq_avg1_q <= stage_q[SWr].ctx.freq_avg1;
      end
    end
  end

  assign avg_keep = slope_third && (stage_q[SWr].hold ? stage_q[SWr].settled : stage_q[SWr].mode == CAR_DD);

  // ---------------------------------------------------------------------------
  // Frequency and phase-jump detectors
  // ---------------------------------------------------------------------------
  fd_state_t                         fd_state;
  // Strobes for the bound checker, the write takes both states on a fixed cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              fd_valid;
  logic                              jump_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  jump_state_t                       jump_state;
  logic                              jump_clear;
  logic                              phase_jump;
  logic                              phase_dir;
  logic                              phase_dir_valid;

  // The normalization gain and its digits are loaded a cycle ahead. The gain
  // is recoded ahead of the digit register, so that the digit flops drive the
  // rows of the gain products straight.
  logic        [ NormGainW-1:0]      fd_gain_q;
  logic        [DataDigits-1:0][2:0] fd_gain_digits;
  logic        [DataDigits-1:0][2:0] fd_gain_digits_q;
  fd_state_t                         fd_state_in;

  tqm_booth #(
      .Width(DataW)
  ) u_fd_gain_digits (
      .value ({1'b0, stage_q[SY].ctx.fd.gain}),
      .negate(1'b0),
      .digits(fd_gain_digits)
  );

  always_ff @(posedge clk) begin
    if (at_cycle(TY - 1, phase_q)) begin
      fd_gain_q        <= stage_q[SY].ctx.fd.gain;
      fd_gain_digits_q <= fd_gain_digits;
    end
  end

  always_comb begin
    fd_state_in      = stage_q[SY].ctx.fd;
    fd_state_in.gain = fd_gain_q;
  end

  // fd_err and fd_lock reach the loop and the metrics as the state read at the
  // channel's next slot, so the outputs of this symbol are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  tqm_car_fd u_fd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (y.valid),
      .state_in   (fd_state_in),
      .gain_digits(fd_gain_digits_q),
      .y          (y_data),
      .qam        (stage_q[SY].qam),
      .clear      (stage_q[SY].init || stage_q[SY].mode != CAR_FD),
      .hold       (stage_q[SY].freeze),
      .out_valid  (fd_valid),
      .state_out  (fd_state),
      .fd_err     (),
      .fd_lock    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign jump_clear = stage_q[SPd].init || stage_q[SPd].mode != CAR_DD
      || stage_q[SPd].state != SUP_LOCKED;

  tqm_car_jump u_jump (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_valid      (slc.valid),
      .err            (slc.res.err),
      .in_valid       (stage_q[SPd].valid && at_cycle(TPd, phase_q)),
      .state_in       (stage_q[SPd].ctx.jump),
      .pd             (pd_q),
      .qam            (stage_q[SPd].qam),
      .clear          (jump_clear),
      .hold           (stage_q[SPd].freeze),
      .out_valid      (jump_valid),
      .state_out      (jump_state),
      .phase_jump     (phase_jump),
      .phase_dir      (phase_dir),
      .phase_dir_valid(phase_dir_valid)
  );

  // Both detectors finish after TMet, so the metrics come from the state read.
  // Their states and the jump report arrive in the cycle of the segment write.

  // ---------------------------------------------------------------------------
  // Context write and outputs
  // ---------------------------------------------------------------------------
  car_ctx_t write_ctx;

  always_comb begin
    write_ctx            = stage_q[SWr].ctx;
    write_ctx.phi        = phi1_q;
    write_ctx.integ      = integ2_q;
    write_ctx.slope      = slope_q;
    write_ctx.slope_avg1 = avg1_q;
    write_ctx.slope_avg2 = avg2_q;
    write_ctx.freq_avg1  = avg_keep ? freq_avg1_q : integ2_q;
    write_ctx.freq_avg2  = avg_keep ? stage_q[SWr].ctx.freq_avg2 : integ2_q;
    write_ctx.fd         = fd_state;
    write_ctx.jump       = jump_state;
    write_ctx.jump_seen  = phase_jump;
    write_ctx.jump_dir   = phase_dir;
    write_ctx.jump_valid = phase_dir_valid;
    if (stage_q[SWr].save) begin
      write_ctx.save_fine   = integ2_q;
      write_ctx.save_coarse = stage_q[SWr].ctx.coarse;
    end
  end

  assign seg.wr_valid        = stage_q[SWr].valid && at_cycle(TCarWr, phase_q);
  assign seg.wr_data         = write_ctx;

  assign coarse.valid        = stage_q[SCoarse].valid && at_cycle(TCoarse, phase_q);
  assign coarse.freq         = stage_q[SCoarse].mix;

  assign met.car_freq        = stage_q[SMet].ctx.integ;
  assign met.fd_lock         = stage_q[SMet].ctx.fd.count == FdCountW'(FdLockRun);
  assign met.sweep_expired   = stage_q[SMet].expired;
  assign met.phase_jump      = stage_q[SMet].ctx.jump_seen;
  assign met.phase_dir       = stage_q[SMet].ctx.jump_dir;
  assign met.phase_dir_valid = stage_q[SMet].ctx.jump_valid;

endmodule
