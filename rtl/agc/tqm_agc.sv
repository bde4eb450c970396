// =============================================================================
// tqm_agc.sv : power detection, impulse gate and gain control
// =============================================================================

module tqm_agc
  import tqm_pkg::*;
  import tqm_agc_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          tqm_slot_if.dst slot,
          tqm_seg_if.unit seg,
          tqm_pair_if.dst interp,
          tqm_pair_if.dst mf,
          tqm_pair_if.src scaled,
          tqm_gate_if.src gate,
          tqm_met_if.agc  met
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  // A value computed at cycle c is kept in a chain of registers reloaded every
  // 4 cycles, so entry j holds it during cycles c+4j+1 to c+4j+4.
  localparam int unsigned DescHold = 9;  // cycles 1 to 36
  localparam int unsigned GainHold = 6;  // cycles 14 to 37
  localparam int unsigned PowHold = 3;  // cycles 14 to 25
  localparam int unsigned NextHold = 3;  // Ps', Pl', count, freeze
  localparam int unsigned LogHold = 6;  // cycles 27 to 50
  localparam int unsigned LastLive = TMet;

  typedef struct packed {
    logic       init;
    qam_e       qam;
    logic [3:0] imp_shift;
    logic [3:0] agc_shift;
    logic       freeze;
    logic       reseed;
  } desc_t;

  typedef struct packed {
    logic [PowW-1:0] pshort;
    logic [PowW-1:0] plong;
    logic [ArmW-1:0] armed;
  } pow_t;

  typedef struct packed {
    logic [PowW-1:0] pshort;
    logic [PowW-1:0] plong;
    logic [ArmW-1:0] armed;
    logic            freeze;
  } next_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned MulW = GainW + 1;  // signed operand of a product
  localparam int unsigned WordW = 2 * MulW;
  localparam int unsigned Digits = MulW / 2 + 1;

  typedef logic [WordW-1:0] word_t;

  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  // ---------------------------------------------------------------------------
  // Slot strobes
  // ---------------------------------------------------------------------------
  logic [LastLive:1] live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[LastLive-1:1], slot.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  desc_t desc_in;
  desc_t desc_q  [DescHold];

  assign desc_in = '{
          init: slot.slot.init,
          qam: slot.slot.cfg.mode.qam,
          imp_shift: slot.slot.cfg.freeze.imp_shift,
          agc_shift: slot.slot.cfg.adapt.agc_shift,
          freeze: slot.slot.mode.freeze,
          reseed: slot.slot.mode.reseed
      };

  tqm_hold #(
      .data_t(desc_t),
      .Depth (DescHold)
  ) u_hold_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .start(slot.valid),
      .d    (desc_in),
      .stage(desc_q)
  );

  // ---------------------------------------------------------------------------
  // Context read, reset values on init
  // ---------------------------------------------------------------------------
  agc_ctx_t                rd_ctx;
  logic     [GainAccW-1:0] gain_q      [GainHold];
  pow_t                    pow_in;
  pow_t                    pow_q       [ PowHold];
  logic     [    PowW-1:0] thresh_q    [ PowHold];
  logic     [        46:0] thresh_wide;

  always_comb begin
    rd_ctx = agc_ctx_t'(seg.rd_data);
    if (desc_q[3].init) begin
      rd_ctx = '{
          gain: gain_reset(desc_q[3].qam),
          pshort: '0,
          plong: '0,
          armed: '0,
          prev_on: '0,
          corr: '0
      };
    end
  end

  tqm_hold #(
      .data_t(logic [GainAccW-1:0]),
      .Depth (GainHold)
  ) u_hold_gain (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live_q[TAgcCtx]),
      .d    (rd_ctx.gain),
      .stage(gain_q)
  );

  assign pow_in = '{pshort: rd_ctx.pshort, plong: rd_ctx.plong, armed: rd_ctx.armed};

  tqm_hold #(
      .data_t(pow_t),
      .Depth (PowHold)
  ) u_hold_pow (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live_q[TAgcCtx]),
      .d    (pow_in),
      .stage(pow_q)
  );

  // impulse threshold Pl 2^imp, saturated to 32 bits
  assign thresh_wide = {15'd0, pow_q[0].plong} << desc_q[3].imp_shift;

  tqm_hold #(
      .data_t(logic [PowW-1:0]),
      .Depth (PowHold)
  ) u_hold_thresh (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live_q[TAgcCtx+1]),
      .d    ((|thresh_wide[46:PowW]) ? '1 : thresh_wide[PowW-1:0]),
      .stage(thresh_q)
  );

  // ---------------------------------------------------------------------------
  // Power detection
  // ---------------------------------------------------------------------------
  csa_t                   square_i_q;
  csa_t                   square_q_q;
  logic        [PowW-1:0] power_q;
  logic signed [  PowW:0] short_diff_q;
  logic signed [  PowW:0] long_diff_q;
  logic        [PowW-1:0] short_new_q;
  logic        [PowW-1:0] long_upd_q;
  // Both averages stay between their old value and p, so the top bits of each
  // sum are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                  power_sum;
  word_t                  short_diff;
  word_t                  long_diff;
  word_t                  short_sum;
  word_t                  long_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  csa_t                   mid_sq_i_q;
  csa_t                   mid_sq_q_q;
  logic        [PowW-1:0] mid_power_q;
  logic                   over_q;
  logic                   armed_full;
  logic                   impulse;
  logic                   loss;
  gate_t                  gate_q;

  // On-time squares in carry-save form
  digits_t                on_i_digits;
  digits_t                on_q_digits;
  csa_t                   square_i;
  csa_t                   square_q;
  csa_t                   power_pair;

  // Mid squares in carry-save form
  digits_t                mid_i_digits;
  digits_t                mid_q_digits;
  csa_t                   mid_sq_i;
  csa_t                   mid_sq_q;
  csa_t                   mid_pair;
  // mag2(z_mid) stays below 2^31
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                  mid_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_booth #(
      .Width(MulW)
  ) u_on_i_digits (
      .value (MulW'(interp.pair.on.i)),
      .negate(1'b0),
      .digits(on_i_digits)
  );

  tqm_booth #(
      .Width(MulW)
  ) u_on_q_digits (
      .value (MulW'(interp.pair.on.q)),
      .negate(1'b0),
      .digits(on_q_digits)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_square_i (
      .x     (MulW'(interp.pair.on.i)),
      .digits(on_i_digits),
      .sum   (square_i.sum),
      .carry (square_i.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_square_q (
      .x     (MulW'(interp.pair.on.q)),
      .digits(on_q_digits),
      .sum   (square_q.sum),
      .carry (square_q.carry)
  );

  tqm_booth #(
      .Width(MulW)
  ) u_mid_i_digits (
      .value (MulW'(interp.pair.mid.i)),
      .negate(1'b0),
      .digits(mid_i_digits)
  );

  tqm_booth #(
      .Width(MulW)
  ) u_mid_q_digits (
      .value (MulW'(interp.pair.mid.q)),
      .negate(1'b0),
      .digits(mid_q_digits)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_mid_sq_i (
      .x     (MulW'(interp.pair.mid.i)),
      .digits(mid_i_digits),
      .sum   (mid_sq_i.sum),
      .carry (mid_sq_i.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_mid_sq_q (
      .x     (MulW'(interp.pair.mid.q)),
      .digits(mid_q_digits),
      .sum   (mid_sq_q.sum),
      .carry (mid_sq_q.carry)
  );

  tqm_csa #(
      .Width(WordW),
      .Terms(4)
  ) u_mid_csa (
      .terms({mid_sq_i_q, mid_sq_q_q}),
      .sum  (mid_pair.sum),
      .carry(mid_pair.carry)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_mid_add (
      .a       (mid_pair.sum),
      .b       (mid_pair.carry),
      .carry_in(1'b0),
      .sum     (mid_sum)
  );

  tqm_csa #(
      .Width(WordW),
      .Terms(4)
  ) u_power_csa (
      .terms({square_i_q, square_q_q}),
      .sum  (power_pair.sum),
      .carry(power_pair.carry)
  );

  always_ff @(posedge clk) begin
    if (interp.valid) begin
      square_i_q <= square_i;
      square_q_q <= square_q;
      mid_sq_i_q <= mid_sq_i;
      mid_sq_q_q <= mid_sq_q;
    end
    if (live_q[TInterp+1]) begin
      power_q     <= power_sum[PowW-1:0];
      mid_power_q <= mid_sum[PowW-1:0];
    end
    if (live_q[TInterp+2]) begin
      short_diff_q <= signed'(short_diff[PowW:0]);
      long_diff_q  <= signed'(long_diff[PowW:0]);
      over_q       <= (power_q > thresh_q[1]) || (mid_power_q > thresh_q[1]);
    end
    if (live_q[TInterp+3]) begin
      short_new_q <= short_sum[PowW-1:0];
      long_upd_q  <= long_sum[PowW-1:0];
    end
  end

  tqm_add_split #(
      .Width(WordW)
  ) u_power_add (
      .a       (power_pair.sum),
      .b       (power_pair.carry),
      .carry_in(1'b0),
      .sum     (power_sum)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_short_diff_add (
      .a       (WordW'(power_q)),
      .b       (~WordW'(pow_q[1].pshort)),
      .carry_in(1'b1),
      .sum     (short_diff)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_long_diff_add (
      .a       (WordW'(power_q)),
      .b       (~WordW'(pow_q[1].plong)),
      .carry_in(1'b1),
      .sum     (long_diff)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_short_sum_add (
      .a       (WordW'(pow_q[2].pshort)),
      .b       (WordW'(short_diff_q >>> ShortShift)),
      .carry_in(1'b0),
      .sum     (short_sum)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_long_sum_add (
      .a       (WordW'(pow_q[2].plong)),
      .b       (WordW'(long_diff_q >>> LongShift)),
      .carry_in(1'b0),
      .sum     (long_sum)
  );

  assign armed_full = (pow_q[2].armed == ArmCount);
  // A reseed slot takes Ps' as the new reference and raises no impulse. The
  // larger power of the pair catches a burst before the short average does.
  assign impulse = armed_full && !desc_q[5].reseed && (over_q || (short_new_q > thresh_q[2]));
  assign loss = armed_full && (short_new_q[PowW-1:PowW-4] == '0)
      && ({short_new_q[PowW-5:0], 4'd0} < pow_q[2].plong);

  always_ff @(posedge clk) begin
    if (live_q[TGate-1]) begin
      gate_q <= '{freeze: desc_q[5].freeze || impulse, impulse: impulse, loss: loss};
    end
  end

  assign gate.valid = live_q[TGate];
  assign gate.gate  = gate_q;

  // ---------------------------------------------------------------------------
  // Band-edge correlation, checked by the sequencer
  // ---------------------------------------------------------------------------
  band_t band_rd;
  band_t band_wr;
  corr_t corr_met;

  assign band_rd = '{prev_on: rd_ctx.prev_on, corr: rd_ctx.corr};

  tqm_agc_edge u_edge (
      .clk     (clk),
      .rst_n   (rst_n),
      .live    (live_q),
      .interp  (interp),
      .band_rd (band_rd),
      .freeze  (gate_q.freeze),
      .band_wr (band_wr),
      .corr_met(corr_met)
  );

  assign met.band_corr = corr_met;

  // ---------------------------------------------------------------------------
  // Averages and count for the write
  // ---------------------------------------------------------------------------
  next_t            next_in;
  next_t            next_q    [NextHold];
  logic  [PowW-1:0] long_next;

  always_comb begin
    if (desc_q[5].reseed) long_next = short_new_q;
    else if (gate_q.freeze) long_next = pow_q[2].plong;
    else long_next = long_upd_q;
  end

  assign next_in = '{
          pshort: short_new_q,
          plong: long_next,
          armed: armed_full ? ArmCount : pow_q[2].armed + 1'b1,
          freeze: gate_q.freeze
      };

  tqm_hold #(
      .data_t(next_t),
      .Depth (NextHold)
  ) u_hold_next (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live_q[TGate]),
      .d    (next_in),
      .stage(next_q)
  );

  // ---------------------------------------------------------------------------
  // Power report, U5.11 log2 of Pl'
  // ---------------------------------------------------------------------------
  logic [     4:0] lead;
  logic [     4:0] lead_q;
  logic [PowW-1:0] lead_src_q;
  logic [    10:0] mantissa;
  logic [LogW-1:0] log_q      [LogHold];

  always_comb begin
    lead = '0;
    for (int unsigned b = 0; b < PowW; b++) begin
      if (next_q[0].plong[b]) lead = 5'(b);
    end
  end

  // 11 bits below the leading one, zero-filled for a small Pl'
  assign mantissa = 11'({lead_src_q, 11'd0} >> lead_q);

  always_ff @(posedge clk) begin
    if (live_q[TGate+1]) begin
      lead_q     <= lead;
      lead_src_q <= next_q[0].plong;
    end
  end

  tqm_hold #(
      .data_t(logic [LogW-1:0]),
      .Depth (LogHold)
  ) u_hold_log (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live_q[TGate+2]),
      .d    ((lead_src_q == '0) ? '0 : {lead_q, mantissa}),
      .stage(log_q)
  );

  assign met.power = log_q[LogHold-1];

  // ---------------------------------------------------------------------------
  // Scaling
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdW = GainW + DataW + 1;
  localparam logic signed [ProdW-1:0] ScaleHalf = 1 <<< (GainFrac - 1);
  localparam logic signed [ProdW-1:0] ScaleMax = 32767;
  localparam logic signed [ProdW-1:0] ScaleMin = -32768;

  digits_t gain_digits_q;
  csa_t    prod_q        [4];
  cplx_t   y_mid_q;
  cplx_t   y_on_q;
  pair_t   scaled_q;

  digits_t gain_digits;
  csa_t    prod          [4];
  word_t   prod_sum      [4];
  cplx_t   y_on;

  function automatic logic signed [DataW-1:0] scale_round(input word_t x);
    logic signed [ProdW-1:0] r;
    r = ProdW'($signed(x) >>> GainFrac);
    if (r > ScaleMax) return 16'sh7FFF;
    if (r < ScaleMin) return 16'sh8000;
    return signed'(r[DataW-1:0]);
  endfunction

  // Digits of gain_q[3], loaded on its strobe
  tqm_booth #(
      .Width(MulW)
  ) u_gain_digits (
      .value ({1'b0, gain_q[2][GainAccW-1-:GainW]}),
      .negate(1'b0),
      .digits(gain_digits)
  );

  // The block is kept, because synthesis would join the signs of the digits
  // with the equal bits of gain_q[3], and those flops would then drive the
  // rows of all four products besides their own loads.
  (* keep *)
  always_ff @(posedge clk) begin
    if (live_q[TAgcCtx+4*3]) begin
      gain_digits_q <= gain_digits;
    end
  end

  // Products of the filter outputs and their rounded sums
  for (genvar k = 0; k < 4; k++) begin : g_scale
    logic signed [DataW-1:0] source;
    logic signed [ MulW-1:0] x;
    csa_t                    round_pair;

    assign source = (k == 0) ? mf.pair.mid.i :
                    (k == 1) ? mf.pair.mid.q :
                    (k == 2) ? mf.pair.on.i : mf.pair.on.q;
    assign x = MulW'(source);

    tqm_mul_cs #(
        .XW    (MulW),
        .Digits(Digits),
        .Width (WordW)
    ) u_mul (
        .x     (x),
        .digits(gain_digits_q),
        .sum   (prod[k].sum),
        .carry (prod[k].carry)
    );

    tqm_csa #(
        .Width(WordW),
        .Terms(3)
    ) u_round_csa (
        .terms({prod_q[k], WordW'(ScaleHalf)}),
        .sum  (round_pair.sum),
        .carry(round_pair.carry)
    );

    tqm_add_split #(
        .Width(WordW)
    ) u_round_add (
        .a       (round_pair.sum),
        .b       (round_pair.carry),
        .carry_in(1'b0),
        .sum     (prod_sum[k])
    );
  end

  assign y_on = '{q: scale_round(prod_sum[3]), i: scale_round(prod_sum[2])};

  always_ff @(posedge clk) begin
    if (mf.valid) begin
      prod_q <= prod;
    end
    if (live_q[TMf+1]) begin
      y_mid_q <= '{q: scale_round(prod_sum[1]), i: scale_round(prod_sum[0])};
      y_on_q  <= y_on;
    end
    if (live_q[TAgcOut-1]) begin
      scaled_q <= '{on: y_on_q, mid: y_mid_q};
    end
  end

  assign scaled.valid = live_q[TAgcOut];
  assign scaled.pair  = scaled_q;

  // ---------------------------------------------------------------------------
  // Gain update
  // ---------------------------------------------------------------------------
  localparam int unsigned GainSumW = GainAccW + 2;
  localparam int unsigned GainMinBit = $clog2(GainMin);
  // Rounding half of the ratio, less 2048 in Q4.11
  localparam word_t ErrBias = WordW'(8192) - (WordW'(2048) << 14);

  csa_t                       out_sq_i_q;
  csa_t                       out_sq_q_q;
  logic        [        19:0] out_round;
  logic        [     PnW-1:0] pn_q;
  digits_t                    recip_digits_q;
  csa_t                       ratio_q;
  logic signed [        19:0] err_wide;
  logic signed [    ErrW-1:0] err_q;
  digits_t                    step_digits_q;
  csa_t                       step_q;
  logic        [         3:0] step_sh_q;
  word_t                      step_round_q;
  word_t                      large_mask_q;
  logic        [GainSumW-1:0] step_shift_q;
  logic                       step_large_q;
  logic signed [GainSumW-1:0] gain_sum;
  logic                       gain_low;
  logic                       gain_high;
  logic        [GainAccW-1:0] gain_new;

  digits_t                    recip_digits;
  csa_t                       ratio;
  csa_t                       ratio_pair;
  word_t                      ratio_sum;
  csa_t                       step;
  csa_t                       step_pair;
  word_t                      step_sum;
  digits_t                    out_i_digits;
  digits_t                    out_q_digits;
  digits_t                    out_i_digits_q;
  digits_t                    out_q_digits_q;
  csa_t                       out_sq_i;
  csa_t                       out_sq_q;
  csa_t                       out_pair;
  // Only the rounded bits 12 to 31 of the sum are read
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                      out_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_round = out_sum[31:12];
  assign err_wide  = 20'($signed(ratio_sum) >>> 14);

  tqm_booth #(
      .Width(MulW)
  ) u_recip_digits (
      .value ({1'b0, recip(desc_q[6].qam)}),
      .negate(1'b0),
      .digits(recip_digits)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_ratio (
      .x     ({1'b0, pn_q}),
      .digits(recip_digits_q),
      .sum   (ratio.sum),
      .carry (ratio.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_step (
      .x     (MulW'(err_q)),
      .digits(step_digits_q),
      .sum   (step.sum),
      .carry (step.carry)
  );

  tqm_csa #(
      .Width(WordW),
      .Terms(3)
  ) u_ratio_csa (
      .terms({ratio_q, ErrBias}),
      .sum  (ratio_pair.sum),
      .carry(ratio_pair.carry)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_ratio_add (
      .a       (ratio_pair.sum),
      .b       (ratio_pair.carry),
      .carry_in(1'b0),
      .sum     (ratio_sum)
  );

  // Rounded step in carry-save form, added in the next cycle
  tqm_csa #(
      .Width(WordW),
      .Terms(3)
  ) u_step_csa (
      .terms({step, step_round_q}),
      .sum  (step_pair.sum),
      .carry(step_pair.carry)
  );

  // The step is shifted in the cycle of its add, so it takes a prefix adder.
  // The fixed part of the shift, 3, is wiring, which leaves four mux levels.
  tqm_add_prefix #(
      .Width(WordW)
  ) u_step_add (
      .a       (step_q.sum),
      .b       (step_q.carry),
      .carry_in(1'b0),
      .sum     (step_sum)
  );

  // Output squares in carry-save form, rounded in the next cycle. Their
  // digits are recoded as the output is rounded.
  tqm_booth #(
      .Width(MulW)
  ) u_out_i_digits (
      .value (MulW'(y_on.i)),
      .negate(1'b0),
      .digits(out_i_digits)
  );

  tqm_booth #(
      .Width(MulW)
  ) u_out_q_digits (
      .value (MulW'(y_on.q)),
      .negate(1'b0),
      .digits(out_q_digits)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_out_sq_i (
      .x     (MulW'(y_on_q.i)),
      .digits(out_i_digits_q),
      .sum   (out_sq_i.sum),
      .carry (out_sq_i.carry)
  );

  tqm_mul_cs #(
      .XW    (MulW),
      .Digits(Digits),
      .Width (WordW)
  ) u_out_sq_q (
      .x     (MulW'(y_on_q.q)),
      .digits(out_q_digits_q),
      .sum   (out_sq_q.sum),
      .carry (out_sq_q.carry)
  );

  tqm_csa #(
      .Width(WordW),
      .Terms(5)
  ) u_out_csa (
      .terms({out_sq_i_q, out_sq_q_q, WordW'(2048)}),
      .sum  (out_pair.sum),
      .carry(out_pair.carry)
  );

  tqm_add_split #(
      .Width(WordW)
  ) u_out_add (
      .a       (out_pair.sum),
      .b       (out_pair.carry),
      .carry_in(1'b0),
      .sum     (out_sum)
  );

  // Copies of desc_q[7], gain_q[4] and desc_q[8] fields, loaded on their
  // strobes so that the products start from recoded digits
  always_ff @(posedge clk) begin
    if (live_q[4*7]) begin
      recip_digits_q <= recip_digits;
      step_round_q   <= WordW'(1) << (5'(desc_q[6].agc_shift) + 5'd2);
    end
    if (live_q[TAgcCtx+4*4]) begin
      step_digits_q <= gain_digits_q;
    end
    if (live_q[4*8]) begin
      step_sh_q <= desc_q[7].agc_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (live_q[TMf+1]) begin
      out_i_digits_q <= out_i_digits;
      out_q_digits_q <= out_q_digits;
    end
    if (live_q[TAgcOut-1]) begin
      out_sq_i_q <= out_sq_i;
      out_sq_q_q <= out_sq_q;
    end
    if (live_q[TAgcOut]) begin
      pn_q <= (|out_round[19:PnW]) ? '1 : out_round[PnW-1:0];
    end
    if (live_q[TAgcOut+1]) begin
      ratio_q <= ratio;
    end
    if (live_q[TAgcOut+2]) begin
      err_q <= (err_wide > 20'sd32767) ? 16'sh7FFF : signed'(err_wide[ErrW-1:0]);
    end
    if (live_q[TAgcOut+3]) begin
      step_q       <= step_pair;
      large_mask_q <= ~((WordW'(1) << (6'(desc_q[7].agc_shift) + 6'd27)) - 1'b1);
    end
    if (live_q[TAgcOut+4]) begin
      step_shift_q <= GainSumW'(($signed(step_sum) >>> 3) >>> step_sh_q);
      step_large_q <= !step_sum[WordW-1] && (|(step_sum & large_mask_q));
    end
  end

  // A step of 2^24 or more takes the gain to its minimum whatever its old
  // value, so only the low bits of the step are kept for the add. Its mask
  // test runs beside the shift. The error is never below -2048, so no step
  // reaches -2^24.
  tqm_add_prefix #(
      .Width(GainSumW)
  ) u_gain_add (
      .a       (GainSumW'(gain_q[5])),
      .b       (~step_shift_q),
      .carry_in(1'b1),
      .sum     (gain_sum)
  );

  // The limits are tested on the sum bits, so that no compare follows the
  // add. This holds because GainMin is a power of two and GainMax is all ones.
  assign gain_low  = gain_sum[GainSumW-1] || gain_sum[GainSumW-2:GainMinBit] == '0;
  assign gain_high = !gain_sum[GainSumW-1] && gain_sum[GainSumW-2];

  always_comb begin
    if (next_q[2].freeze) begin
      gain_new = gain_q[5];
    end else if (step_large_q) begin
      gain_new = GainMin;
    end else if (gain_low) begin
      gain_new = GainMin;
    end else if (gain_high) begin
      gain_new = GainMax;
    end else begin
      gain_new = gain_sum[GainAccW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Context write
  // ---------------------------------------------------------------------------
  assign seg.wr_valid = live_q[TAgcWr];
  agc_ctx_t wr_ctx;

  always_comb begin
    wr_ctx = '{
        gain: gain_new,
        pshort: next_q[2].pshort,
        plong: next_q[2].plong,
        armed: next_q[2].armed,
        prev_on: band_wr.prev_on,
        corr: band_wr.corr
    };
  end

  assign seg.wr_data = AgcCtxW'(wr_ctx);

endmodule
