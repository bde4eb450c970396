// =============================================================================
// tqm_sup.sv : per-channel acquisition and lock sequencer
// =============================================================================

module tqm_sup
  import tqm_pkg::*;
  import tqm_sup_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          tqm_slot_if.dst slot,
          tqm_seg_if.unit seg,
          tqm_met_if.sup  met,
          tqm_gate_if.dst gate,
          tqm_slc_if.dst  slc,
          tqm_mode_if.sup mode,
          tqm_csr_if.sup  csr,
          tqm_beat_if.src beat
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  // A value computed at cycle c is kept in a chain of registers reloaded every
  // 4 cycles, so entry j holds it during cycles c+4j+1 to c+4j+4.
  localparam int unsigned TCtx = TSupRd + 1;  // 41
  localparam int unsigned TCmp = TMet + 1;  // 49
  localparam int unsigned TNext = TMet + 2;  // 50
  localparam int unsigned DescHold = 14;  // cycles 1 to 56
  localparam int unsigned GateHold = 8;  // cycles 25 to 56
  localparam int unsigned CtxHold = 3;  // cycles 42 to 53
  localparam int unsigned SlcHold = 2;  // cycles 46 to 53
  localparam int unsigned MetHold = 2;  // cycles 49 to 56
  localparam int unsigned LastLive = TSupWr;

  // The lock levels of cfg.lock without acq_err, which no rule reads
  typedef struct packed {
    logic [15:0] loss_err;
    logic [15:0] save_mer;
    logic [15:0] lock_mer;
    logic [15:0] track_timeout;
  } levels_t;

  typedef struct packed {
    logic           init;
    logic [ChW-1:0] ch;
    sup_state_e     state;
    logic           first;
    levels_t        lock;
    logic [7:0]     hangover;
    logic [11:0]    max_len;
    qam_e           qam;
  } desc_t;

  typedef struct packed {
    logic [SoftW-1:0]  soft_q;
    logic [SoftW-1:0]  soft_i;
    logic [LevelW-1:0] level_q;
    logic [LevelW-1:0] level_i;
  } soft_t;

  typedef struct packed {
    logic [15:0] mer_db;
    logic        mer_new;
    logic [15:0] err_short;
    logic        fd_lock;
    logic        sweep_expired;
    logic [15:0] cma_cost;
    logic [15:0] tap_energy;
    logic        phase_jump;
    logic        phase_dir;
    logic        phase_dir_valid;
    logic [31:0] car_freq;
    logic [31:0] tim_freq;
    logic [15:0] power;
    logic        coef_sat;
  } met_t;

  typedef struct packed {
    logic handover;
    logic expired;
    logic lock;
    logic track_fail;
    logic warm_fail;
    logic save;
    logic loss;
    logic timeout;
    logic settled;
    logic band_ok;
    logic freeze_end;
  } cmp_t;

  typedef struct packed {
    timer_t             timer;
    logic [DivW-1:0]    div;
    logic [FrozenW-1:0] frozen;
  } inc_t;

  typedef struct packed {
    sup_state_e         state;
    timer_t             timer;
    logic [HoldW-1:0]   hold;
    logic [DivW-1:0]    div;
    logic [FrozenW-1:0] frozen;
    logic               reseed;
    logic               save;
    logic               restore;
    logic               first;
    logic               ev_lock;
    logic               ev_lock_loss;
    logic               ev_warm;
    logic               ev_cold;
    logic               ev_diverge;
    logic               ev_impulse;
    mode_t              mode;
  } next_t;

  // ---------------------------------------------------------------------------
  // Slot strobes and held inputs
  // ---------------------------------------------------------------------------
  logic  [LastLive:1] live_q;
  desc_t              desc_q [DescHold];
  gate_t              gate_q [GateHold];
  soft_t              soft_q [ SlcHold];
  met_t               met_q  [ MetHold];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[LastLive-1:1], slot.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (slot.valid) begin
      desc_q[0] <= '{
          init: slot.slot.init,
          ch: slot.slot.ch,
          state: slot.slot.mode.state,
          first: slot.slot.first,
          lock: '{
              loss_err: slot.slot.cfg.lock.loss_err,
              save_mer: slot.slot.cfg.lock.save_mer,
              lock_mer: slot.slot.cfg.lock.lock_mer,
              track_timeout: slot.slot.cfg.lock.track_timeout
          },
          hangover: slot.slot.cfg.freeze.hangover,
          max_len: slot.slot.cfg.freeze.max_len,
          qam: slot.slot.cfg.mode.qam
      };
    end
    for (int unsigned j = 1; j < DescHold; j++) begin
      if (live_q[4*j]) desc_q[j] <= desc_q[j-1];
    end

    if (gate.valid) gate_q[0] <= gate.gate;
    for (int unsigned j = 1; j < GateHold; j++) begin
      if (live_q[TGate+4*j]) gate_q[j] <= gate_q[j-1];
    end

    if (slc.valid) begin
      soft_q[0] <= '{
          soft_q: slc.res.soft_q,
          soft_i: slc.res.soft_i,
          level_q: slc.res.level_q,
          level_i: slc.res.level_i
      };
    end
    for (int unsigned j = 1; j < SlcHold; j++) begin
      if (live_q[TSlc+4*j]) soft_q[j] <= soft_q[j-1];
    end

    if (met.valid) begin
      met_q[0] <= '{
          mer_db: met.mer_db,
          mer_new: met.mer_new,
          err_short: met.err_short,
          fd_lock: met.fd_lock,
          sweep_expired: met.sweep_expired,
          cma_cost: met.cma_cost,
          tap_energy: met.tap_energy,
          phase_jump: met.phase_jump,
          phase_dir: met.phase_dir,
          phase_dir_valid: met.phase_dir_valid,
          car_freq: met.car_freq,
          tim_freq: met.tim_freq,
          power: met.power,
          coef_sat: met.coef_sat
      };
    end
    for (int unsigned j = 1; j < MetHold; j++) begin
      if (live_q[TMet+4*j]) met_q[j] <= met_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Context read, reset values on init
  // ---------------------------------------------------------------------------
  sup_ctx_t rd_ctx;
  sup_ctx_t ctx_q  [CtxHold];

  always_comb begin
    rd_ctx = sup_ctx_t'(seg.rd_data);
    if (desc_q[10].init) rd_ctx = '0;
  end

  always_ff @(posedge clk) begin
    if (live_q[TCtx]) ctx_q[0] <= rd_ctx;
    for (int unsigned j = 1; j < CtxHold; j++) begin
      if (live_q[TCtx+4*j]) ctx_q[j] <= ctx_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold comparisons and counts
  // ---------------------------------------------------------------------------
  cmp_t       cmp_q;
  inc_t       inc_q;
  inc_t       inc;
  levels_t    lock;
  gate_t      slot_gate;
  sup_state_e state;
  timer_t     timer;
  logic       fd_needed;
  timer_t     track_fail;
  logic       window;

  assign lock       = desc_q[12].lock;
  assign slot_gate  = gate_q[6];
  assign fd_needed  = (desc_q[12].qam != QAM32) && (desc_q[12].qam != QAM128);
  assign track_fail = (desc_q[12].qam == QAM256) ? TrackFail256 : TrackFail;
  assign window     = met_q[0].mer_new;

  // A symbol in an undefined encoding runs as one in ACQUIRE with a zero
  // count.
  always_comb begin
    state = desc_q[12].state;
    timer = ctx_q[1].timer;
    if (desc_q[12].state > SUP_COLD) begin
      state = SUP_ACQUIRE;
      timer = '0;
    end
  end

  // The timer and the run of frozen symbols saturate, so a zero timeout or
  // max_len never ends the state or the freeze. The timer pauses on a frozen
  // symbol.
  always_comb begin
    inc.timer = (&timer || slot_gate.freeze) ? timer : timer + 1'b1;
    inc.div   = '0;
    if (diverging(met_q[0].tap_energy, met_q[0].cma_cost)) begin
      inc.div = (&ctx_q[1].div) ? ctx_q[1].div : ctx_q[1].div + 1'b1;
    end
    inc.frozen = '0;
    if (slot_gate.freeze) begin
      inc.frozen = (&ctx_q[1].frozen) ? ctx_q[1].frozen : ctx_q[1].frozen + 1'b1;
    end
  end

  function automatic logic diverging(input logic [15:0] tap_energy, input logic [15:0] cma_cost);
    return (tap_energy > TapHigh) || (tap_energy < TapLow) || (cma_cost > CostHigh);
  endfunction

  always_ff @(posedge clk) begin
    if (live_q[TCmp]) begin
      cmp_q <= '{
          handover:
          (
          met_q[0].fd_lock || !fd_needed
          ) && (
          inc.timer >= AcqSettle
          ) && (
          17'(met_q[0].mer_db) + 17'(AcqMargin) >= 17'(lock.lock_mer)
          ),
          expired: met_q[0].sweep_expired,
          lock: window && (met_q[0].mer_db >= lock.lock_mer),
          track_fail: window && (inc.timer >= track_fail),
          warm_fail: window && (inc.timer >= WarmFail),
          save: window && (met_q[0].mer_db >= lock.save_mer),
          loss: (met_q[0].err_short > lock.loss_err) || slot_gate.loss,
          timeout: (lock.track_timeout != '0) && (inc.timer >= {lock.track_timeout, 8'd0}),
          settled: inc.timer >= WarmSettle,
          band_ok: ctx_q[1].band,
          freeze_end: (desc_q[12].max_len != '0) && (inc.frozen >= desc_q[12].max_len)
      };
      inc_q <= inc;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state and counts
  // ---------------------------------------------------------------------------
  next_t             next;
  next_t             next_q;
  logic  [HoldW-1:0] hold;
  logic              active;
  logic              saved_valid;

  assign hold        = ctx_q[2].hold;
  assign active      = (state != SUP_OFF) && (state != SUP_COLD);
  assign saved_valid = mode.saved_valid[desc_q[12].ch];

  // State table, with the lock window of TRACK and WARM ahead of their
  // failed windows and timeouts
  always_comb begin
    next       = '0;
    next.state = state;

    case (state)
      SUP_OFF: begin
        next.state = SUP_ACQUIRE;
      end
      SUP_ACQUIRE: begin
        if (cmp_q.handover) begin
          next.state = SUP_TRACK;
        end else if (cmp_q.expired) begin
          next.state = SUP_COLD;
        end else begin
          next.timer = inc_q.timer;
        end
      end
      SUP_TRACK: begin
        if (cmp_q.lock) begin
          next.state = cmp_q.band_ok ? SUP_LOCKED : SUP_COLD;
        end else if (cmp_q.track_fail) begin
          next.state = SUP_ACQUIRE;
        end else if (cmp_q.timeout) begin
          next.state = SUP_COLD;
        end else begin
          next.timer = inc_q.timer;
        end
      end
      SUP_LOCKED: begin
        if (cmp_q.loss) begin
          next.state = saved_valid ? SUP_WARM : SUP_COLD;
        end else begin
          next.save = cmp_q.save && !slot_gate.freeze;
        end
      end
      SUP_WARM: begin
        if (cmp_q.lock && cmp_q.settled) begin
          next.state = cmp_q.band_ok ? SUP_LOCKED : SUP_COLD;
        end else if (cmp_q.warm_fail || cmp_q.timeout) begin
          next.state = SUP_COLD;
        end else begin
          next.timer = inc_q.timer;
        end
      end
      default: begin
        next.state = SUP_ACQUIRE;
      end
    endcase

    // Divergence overrides every other exit of an active state
    if (active) begin
      next.div = inc_q.div;
      if (inc_q.div >= DivRun) begin
        next.state      = SUP_COLD;
        next.timer      = '0;
        next.div        = '0;
        next.save       = 1'b0;
        next.ev_diverge = 1'b1;
      end
    end

    next.ev_lock      = (state != SUP_LOCKED) && (next.state == SUP_LOCKED);
    next.ev_lock_loss = (state == SUP_LOCKED) && (next.state != SUP_LOCKED);
    next.ev_warm      = (state != SUP_WARM) && (next.state == SUP_WARM);
    next.ev_cold      = (state != SUP_COLD) && (next.state == SUP_COLD);
    next.restore      = next.ev_warm;
    next.first        = next.ev_lock_loss;

    // Freeze hangover, ended by the longest freeze with a reseed of the AGC
    next.ev_impulse   = slot_gate.impulse && (hold == '0);
    next.frozen       = inc_q.frozen;
    if (cmp_q.freeze_end) begin
      next.hold   = '0;
      next.frozen = '0;
      next.reseed = 1'b1;
    end else if (slot_gate.impulse) begin
      next.hold = desc_q[12].hangover;
    end else if (hold != '0) begin
      next.hold = hold - 1'b1;
    end

    // A state change clears the timer, so the modes see the count of the
    // channel's next symbol.
    next.mode = state_mode(next.state, next.timer, next.hold != '0, next.reseed);
  end

  always_ff @(posedge clk) begin
    if (live_q[TNext]) next_q <= next;
  end

  // ---------------------------------------------------------------------------
  // Band-edge check for the channel's next symbol, 256 |Vq| <= 106 Vi
  // ---------------------------------------------------------------------------
  localparam int unsigned FreqW = 32;
  localparam int unsigned TurnW = 6;  // pi I1 in 1/64 turns, -16 to 16
  localparam int unsigned TurnLsb = FreqW - TurnW + 1;
  localparam int unsigned StepW = 5;  // |k|
  localparam logic [StepW-1:0] QuarterStep = 5'd16;  // k of a quarter turn
  localparam int unsigned UnitW = 10;  // C and S, 256 for 1.0
  localparam int unsigned UnitDigits = UnitW / 2;
  localparam int unsigned TurnProdW = CorrW + UnitW;
  localparam int unsigned CmpW = TurnProdW + 9;  // 256 Vq and its sum with 106 Vi
  localparam int unsigned Products = 4;
  localparam int unsigned SideTerms = 5;

  // Products in the order Q.i C, Q.q S, Q.q C, -Q.i S
  localparam int unsigned ViCos = 0;
  localparam int unsigned ViSin = 1;
  localparam int unsigned VqCos = 2;
  localparam int unsigned VqSin = 3;

  // Sides of the window, 106 Vi - 256 Vq and 106 Vi + 256 Vq
  localparam int unsigned Upper = 0;
  localparam int unsigned Lower = 1;

  typedef logic [UnitDigits-1:0][2:0] unit_digits_t;
  typedef logic [TurnProdW-1:0] turn_word_t;
  typedef logic [CmpW-1:0] cmp_word_t;

  typedef struct packed {
    turn_word_t sum;
    turn_word_t carry;
  } turn_cs_t;

  typedef struct packed {
    cmp_word_t sum;
    cmp_word_t carry;
  } cmp_cs_t;

  // round(256 cos(2 pi step / 64)) over the first quadrant
  function automatic logic [UnitW-1:0] unit_cos(input logic [StepW-1:0] step);
    case (step)
      5'd0:    return 10'd256;
      5'd1:    return 10'd255;
      5'd2:    return 10'd251;
      5'd3:    return 10'd245;
      5'd4:    return 10'd237;
      5'd5:    return 10'd226;
      5'd6:    return 10'd213;
      5'd7:    return 10'd198;
      5'd8:    return 10'd181;
      5'd9:    return 10'd162;
      5'd10:   return 10'd142;
      5'd11:   return 10'd121;
      5'd12:   return 10'd98;
      5'd13:   return 10'd74;
      5'd14:   return 10'd50;
      5'd15:   return 10'd25;
      default: return 10'd0;
    endcase
  endfunction

  logic         [   TurnW-1:0] turn;
  logic                        turn_neg;
  logic         [   StepW-1:0] turn_step;
  logic         [   UnitW-1:0] turn_cos;
  logic         [   UnitW-1:0] turn_sin;
  unit_digits_t [Products-1:0] unit_digits;
  unit_digits_t [Products-1:0] unit_digits_q;
  logic         [Products-1:0] unit_negate;
  logic         [   CorrW-1:0] turn_x        [Products];
  turn_cs_t                    turn_prod     [Products];
  turn_cs_t                    turn_prod_q   [Products];
  turn_cs_t                    vi_cs;
  turn_cs_t                    vq_cs;
  turn_cs_t                    vi_cs_q;
  turn_cs_t                    vq_cs_q;
  turn_word_t                  vi;
  turn_word_t                  vq;
  turn_word_t                  vi_q;
  turn_word_t                  vq_q;
  cmp_word_t                   vi_wide;
  cmp_word_t                   vq_wide;
  cmp_cs_t                     side_cs       [       2];
  cmp_cs_t                     side_cs_q     [       2];
  // Only the sign of each side is used
  /* verilator lint_off UNUSEDSIGNAL */
  cmp_word_t                   side          [       2];
  /* verilator lint_on UNUSEDSIGNAL */
  corr_t                       corr_q;
  logic                        band_q;

  // k = asr(I1 + 2^26, 27), and C and S of |k| with the sign of k on S
  assign turn = TurnW'($signed(met.car_freq[FreqW-1:TurnLsb])) + TurnW'(met.car_freq[TurnLsb-1]);
  assign turn_neg = turn[TurnW-1];
  assign turn_step = turn_neg ? StepW'(-turn) : StepW'(turn);
  assign turn_cos = unit_cos(turn_step);
  assign turn_sin = unit_cos(QuarterStep - turn_step);

  assign unit_negate[ViCos] = 1'b0;
  assign unit_negate[ViSin] = turn_neg;
  assign unit_negate[VqCos] = 1'b0;
  assign unit_negate[VqSin] = !turn_neg;

  tqm_booth #(
      .Width(UnitW)
  ) u_cos_digits (
      .value (turn_cos),
      .negate(unit_negate[ViCos]),
      .digits(unit_digits[ViCos])
  );

  tqm_booth #(
      .Width(UnitW)
  ) u_sin_digits (
      .value (turn_sin),
      .negate(unit_negate[ViSin]),
      .digits(unit_digits[ViSin])
  );

  tqm_booth #(
      .Width(UnitW)
  ) u_cos_q_digits (
      .value (turn_cos),
      .negate(unit_negate[VqCos]),
      .digits(unit_digits[VqCos])
  );

  tqm_booth #(
      .Width(UnitW)
  ) u_sin_neg_digits (
      .value (turn_sin),
      .negate(unit_negate[VqSin]),
      .digits(unit_digits[VqSin])
  );

  // Q turned back by pi I1, Vi = Q.i C + Q.q S and Vq = Q.q C - Q.i S
  assign turn_x[ViCos] = corr_q.i;
  assign turn_x[ViSin] = corr_q.q;
  assign turn_x[VqCos] = corr_q.q;
  assign turn_x[VqSin] = corr_q.i;

  for (genvar p = 0; p < Products; p++) begin : g_turn
    tqm_mul_cs #(
        .XW    (CorrW),
        .Digits(UnitDigits),
        .Width (TurnProdW)
    ) u_prod (
        .x     (turn_x[p]),
        .digits(unit_digits_q[p]),
        .sum   (turn_prod[p].sum),
        .carry (turn_prod[p].carry)
    );
  end

  tqm_csa #(
      .Width(TurnProdW),
      .Terms(4)
  ) u_vi_csa (
      .terms({turn_prod_q[ViCos], turn_prod_q[ViSin]}),
      .sum  (vi_cs.sum),
      .carry(vi_cs.carry)
  );

  tqm_csa #(
      .Width(TurnProdW),
      .Terms(4)
  ) u_vq_csa (
      .terms({turn_prod_q[VqCos], turn_prod_q[VqSin]}),
      .sum  (vq_cs.sum),
      .carry(vq_cs.carry)
  );

  tqm_add_split #(
      .Width(TurnProdW)
  ) u_vi_add (
      .a       (vi_cs_q.sum),
      .b       (vi_cs_q.carry),
      .carry_in(1'b0),
      .sum     (vi)
  );

  tqm_add_split #(
      .Width(TurnProdW)
  ) u_vq_add (
      .a       (vq_cs_q.sum),
      .b       (vq_cs_q.carry),
      .carry_in(1'b0),
      .sum     (vq)
  );

  // 106 Vi -+ 256 Vq, with 106 = 64 + 32 + 8 + 2; -256 Vq is ~(256 Vq) + 1,
  // and its 1 enters as the carry of the sign.
  assign vi_wide = CmpW'($signed(vi_q));
  assign vq_wide = CmpW'($signed(vq_q)) << 8;

  tqm_csa #(
      .Width(CmpW),
      .Terms(SideTerms)
  ) u_upper_csa (
      .terms({vi_wide << 6, vi_wide << 5, vi_wide << 3, vi_wide << 1, ~vq_wide}),
      .sum  (side_cs[Upper].sum),
      .carry(side_cs[Upper].carry)
  );

  tqm_csa #(
      .Width(CmpW),
      .Terms(SideTerms)
  ) u_lower_csa (
      .terms({vi_wide << 6, vi_wide << 5, vi_wide << 3, vi_wide << 1, vq_wide}),
      .sum  (side_cs[Lower].sum),
      .carry(side_cs[Lower].carry)
  );

  tqm_add_split #(
      .Width(CmpW)
  ) u_upper_add (
      .a       (side_cs_q[Upper].sum),
      .b       (side_cs_q[Upper].carry),
      .carry_in(1'b1),
      .sum     (side[Upper])
  );

  tqm_add_split #(
      .Width(CmpW)
  ) u_lower_add (
      .a       (side_cs_q[Lower].sum),
      .b       (side_cs_q[Lower].carry),
      .carry_in(1'b0),
      .sum     (side[Lower])
  );

  always_ff @(posedge clk) begin
    if (met.valid) begin
      corr_q        <= met.band_corr;
      unit_digits_q <= unit_digits;
    end
    if (live_q[TMet+1]) turn_prod_q <= turn_prod;
    if (live_q[TMet+2]) begin
      vi_cs_q <= vi_cs;
      vq_cs_q <= vq_cs;
    end
    if (live_q[TMet+3]) begin
      vi_q <= vi;
      vq_q <= vq;
    end
    if (live_q[TMet+4]) side_cs_q <= side_cs;
    if (live_q[TMet+5]) band_q <= !side[Upper][CmpW-1] && !side[Lower][CmpW-1];
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  beat_t beat_q;

  always_ff @(posedge clk) begin
    if (live_q[TOut-1]) begin
      beat_q <= '{
          rsvd: '0,
          flags: '{
              first: desc_q[12].first,
              phase_jump: met_q[0].phase_jump,
              erasure: gate_q[6].freeze,
              drop: 1'b0,
              locked: desc_q[12].state == SUP_LOCKED
          },
          ch: desc_q[12].ch,
          level_q: soft_q[1].level_q,
          level_i: soft_q[1].level_i,
          soft_q: soft_q[1].soft_q,
          soft_i: soft_q[1].soft_i
      };
    end
  end

  assign beat.valid = live_q[TOut];
  assign beat.beat  = beat_q;

  // ---------------------------------------------------------------------------
  // Decision of the slot, with the enable sampled at the write
  // ---------------------------------------------------------------------------
  logic                 write;
  logic       [ChW-1:0] ch;
  logic                 enabled;
  sup_state_e           state_final;
  timer_t               timer_final;
  mode_t                mode_off;

  assign write       = live_q[TSupWr];
  assign ch          = desc_q[13].ch;
  assign enabled     = csr.enable[ch];
  assign state_final = enabled ? next_q.state : SUP_OFF;
  assign timer_final = enabled ? next_q.timer : '0;
  assign mode_off    = state_mode(SUP_OFF, '0, next_q.hold != '0, next_q.reseed);

  // ---------------------------------------------------------------------------
  // Mode flops
  // ---------------------------------------------------------------------------
  // A restart runs only while the channel is out of flight, so it never meets
  // a write of the same channel.
  mode_t [NumCh-1:0] mode_q;
  logic  [NumCh-1:0] save_q;
  logic  [NumCh-1:0] restore_q;
  logic  [NumCh-1:0] first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        mode_q[c] <= state_mode(SUP_OFF, '0, 1'b0, 1'b0);
      end
      save_q    <= '0;
      restore_q <= '0;
      first_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        if (mode.restart[c]) begin
          mode_q[c]    <= state_mode(SUP_ACQUIRE, '0, 1'b0, 1'b0);
          save_q[c]    <= 1'b0;
          restore_q[c] <= 1'b0;
          first_q[c]   <= 1'b0;
        end else if (write && (ch == ChW'(c))) begin
          mode_q[c]    <= enabled ? next_q.mode : mode_off;
          save_q[c]    <= enabled && next_q.save;
          restore_q[c] <= enabled && next_q.restore;
          first_q[c]   <= enabled && next_q.first;
        end
      end
    end
  end

  assign mode.mode          = mode_q;
  assign mode.save          = save_q;
  assign mode.restore       = restore_q;
  assign mode.first         = first_q;

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  assign csr.st_valid       = write;
  assign csr.st_ch          = write ? ch : '0;
  assign csr.st_state       = write ? state_final : SUP_OFF;
  assign csr.st_saved_valid = write && mode.saved_valid[ch];
  assign csr.st_mer         = write ? met_q[1].mer_db : '0;
  assign csr.st_car_freq    = write ? met_q[1].car_freq : '0;
  assign csr.st_tim_freq    = write ? met_q[1].tim_freq : '0;
  assign csr.st_power       = write ? met_q[1].power : '0;
  assign csr.st_coef_sat    = write && met_q[1].coef_sat;
  assign csr.ev_lock        = write && enabled && next_q.ev_lock;
  assign csr.ev_lock_loss   = write && enabled && next_q.ev_lock_loss;
  assign csr.ev_warm        = write && enabled && next_q.ev_warm;
  assign csr.ev_cold        = write && enabled && next_q.ev_cold;
  assign csr.ev_diverge     = write && enabled && next_q.ev_diverge;
  assign csr.ev_phase_jump  = write && met_q[1].phase_jump;
  assign csr.ev_phase_dir   = write && met_q[1].phase_dir;
  assign csr.ev_phase_valid = write && met_q[1].phase_dir_valid;
  assign csr.ev_impulse     = write && next_q.ev_impulse;

  // ---------------------------------------------------------------------------
  // Context write
  // ---------------------------------------------------------------------------
  sup_ctx_t wr_ctx;

  always_comb begin
    wr_ctx = '{
        timer: timer_final,
        hold: next_q.hold,
        div: enabled ? next_q.div : '0,
        frozen: next_q.frozen,
        band: band_q
    };
  end

  assign seg.wr_valid = write;
  assign seg.wr_data  = SupCtxW'(wr_ctx);

endmodule
