// =============================================================================
// tqm_car.sv : carrier recovery loop
// =============================================================================

module tqm_car
  import tqm_pkg::*;
  import tqm_car_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tqm_slot_if.dst   slot,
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
  localparam int unsigned TPhi = TEqOut - 2;
  localparam int unsigned TStep = TCarWr - 2;

  localparam int unsigned SLoad = stage_at(TLoad);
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
  localparam int unsigned OffProdW = MulW + RateW;
  localparam int unsigned OffRound = 1 << (MulW - 1);
  localparam logic signed [CoarseW-1:0] MixRound = 1 << (CoarseFracW - 1);

  typedef struct packed {
    logic              valid;
    logic              init;
    logic              save;
    logic              restore;
    car_mode_e         mode;
    cfg_car_gain_t     gain;
    logic [ShiftW-1:0] offload_shift;
    logic [RateW-1:0]  rate_ratio;
    qam_e              qam;
    logic              hold;
    car_ctx_t          ctx;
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

  // Offload products modulo 2^32, the unsigned ratio with a zero sign bit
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
      .digits(rate_digits),
      .sum   (mul_hi.sum),
      .carry (mul_hi.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW + 1),
      .Digits(Digits),
      .Width (OffProdW)
  ) u_mul_lo (
      .x     ({1'b0, delta_q[MulW-1:0]}),
      .digits(rate_digits),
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
    end

    integ1_q <= integ1;
    mul_hi_q <= mul_hi;
    mul_lo_q <= mul_lo;

    lo_rnd_q <= {1'b0, lo_sum[OffProdW-1:MulW]};
    mul_hi2_q <= mul_hi2;

    conv_q <= conv;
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
          init: slot.slot.init,
          save: slot.slot.save,
          restore: slot.slot.restore,
          mode: slot.slot.mode.car_mode,
          gain: slot.slot.cfg.car_gain,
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
      if (at_cycle(THold, phase_q)) stage_q[SHold].hold <= hold;
      if (at_cycle(TInteg, phase_q)) stage_q[SInteg].ctx.integ <= integ1_q;
      if (at_cycle(TCoarseUp, phase_q)) begin
        stage_q[SCoarseUp].ctx.coarse <= stage_q[SCoarseUp].ctx.coarse + conv_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Derotation and error rotation
  // ---------------------------------------------------------------------------
  cplx_t y_data;


  tqm_car_derot u_derot (
      .clk      (clk),
      .rst_n    (rst_n),
      .phi_valid(at_cycle(TPhi, phase_q)),
      .phi      (stage_q[SPhi].ctx.phi),
      .eq_valid (eqout.valid),
      .ffe      (eqout.ffe),
      .dfe      (eqout.dfe),
      .err_valid(slc.valid),
      .err      (slc.res.err),
      .y_q      (y_data),
      .err_ffe_q(err.ffe),
      .err_dfe_q(err.dfe)
  );

  assign y.valid   = stage_q[SY].valid && at_cycle(TY, phase_q);
  assign y.data    = y_data;
  assign err.valid = stage_q[SErr].valid && at_cycle(TErr, phase_q);

  // ---------------------------------------------------------------------------
  // Phase detector and loop
  // ---------------------------------------------------------------------------
  logic signed [PdW-1:0] pd_q;
  logic signed [FreqW-1:0] integ2_q;
  logic [PhaseAccW-1:0] phi1_q;

  tqm_car_pd u_pd (
      .clk      (clk),
      .y_valid  (y.valid),
      .y        (y_data),
      .dec_valid(slc.valid),
      .dec      (slc.res.dec),
      .mode     (stage_q[SSlc].mode),
      .qam      (stage_q[SSlc].qam),
      .pd_q     (pd_q)
  );

  tqm_car_loop u_loop (
      .clk    (clk),
      .pd     (pd_q),
      .gain   (stage_q[SSlc].gain),
      .step   (at_cycle(TStep, phase_q)),
      .hold   (stage_q[SWr].hold),
      .integ  (stage_q[SWr].ctx.integ),
      .phi    (stage_q[SWr].ctx.phi),
      .integ_q(integ2_q),
      .phi_q  (phi1_q)
  );

  // ---------------------------------------------------------------------------
  // Context write and outputs
  // ---------------------------------------------------------------------------
  car_ctx_t write_ctx;

  always_comb begin
    write_ctx       = stage_q[SWr].ctx;
    write_ctx.phi   = phi1_q;
    write_ctx.integ = integ2_q;
    if (stage_q[SWr].save) begin
      write_ctx.save_fine   = integ2_q;
      write_ctx.save_coarse = stage_q[SWr].ctx.coarse;
    end
  end

  assign seg.wr_valid   = stage_q[SWr].valid && at_cycle(TCarWr, phase_q);
  assign seg.wr_data    = write_ctx;

  assign coarse.valid   = stage_q[SCoarse].valid && at_cycle(TCoarse, phase_q);
  assign coarse.freq    = PhaseAccW'((stage_q[SCoarse].ctx.coarse + MixRound) >>> CoarseFracW);

  assign met.car_freq   = stage_q[SMet].ctx.integ;
  assign met.fd_lock    = 1'b0;
  assign met.phase_jump = 1'b0;
  assign met.phase_dir  = 1'b0;

endmodule
