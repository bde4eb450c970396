// =============================================================================
// tqm_car_fd.sv : carrier frequency detector
// =============================================================================

module tqm_car_fd
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
#(
    localparam int unsigned Digits = (DataW + 1) / 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  fd_state_t                     state_in,
    input  logic        [Digits-1:0][2:0] gain_digits,
    input  cplx_t                         y,
    input  qam_e                          qam,
    input  logic                          clear,
    input  logic                          hold,
    output logic                          out_valid,
    output fd_state_t                     state_out,
    output logic signed [FdErrW-1:0]      fd_err,
    output logic                          fd_lock
);

  localparam int unsigned WideW = 34;
  localparam int unsigned Mag2W = 2 * DataW + 1;
  localparam int unsigned ScaleDigits = (FdScaleW + 2) / 2;
  localparam int unsigned PfShift = 8;
  localparam int unsigned PfWideW = FdFreqW + PfShift;

  typedef logic [WideW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A product or sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic logic signed [DataW-1:0] sat16(input logic signed [WideW-1:0] value);
    if (value > WideW'(32767)) return 16'sh7fff;
    if (value < -WideW'(32768)) return 16'sh8000;
    return DataW'(value);
  endfunction

  // Flipping every sign negates the product
  function automatic digits_t negate_digits(input digits_t digits);
    digits_t flipped;
    for (int d = 0; d < Digits; d++) flipped[d] = {~digits[d][2], digits[d][1:0]};
    return flipped;
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipe
  // ---------------------------------------------------------------------------
  logic      [  LFd:1] valid_q;
  logic      [LFd-1:1] clear_q;
  logic      [LFd-1:1] hold_q;
  qam_e                qam_q   [1:LFd];
  fd_state_t           state_q [1:LFd];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LFd-1:1], in_valid};
  end

  always_ff @(posedge clk) begin
    clear_q    <= {clear_q[LFd-2:1], clear};
    hold_q     <= {hold_q[LFd-2:1], hold};
    qam_q[1]   <= qam;
    state_q[1] <= state_in;
    for (int stage = 2; stage <= LFd; stage++) begin
      qam_q[stage]   <= qam_q[stage-1];
      state_q[stage] <= state_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: squares of y, pending terms
  // ---------------------------------------------------------------------------
  pair_t                              yy_i_q;
  pair_t                              yy_q_q;
  logic        [    PfWideW-1:0]      pf_sum_q;
  logic        [    PfWideW-1:0]      pf_carry_q;
  logic signed [     FdCohW-1:0]      coh1_q;
  digits_t                            y_i_digits;
  digits_t                            y_q_digits;
  logic        [ScaleDigits-1:0][2:0] scale_digits;
  pair_t                              yy_i;
  pair_t                              yy_q;
  logic        [    PfWideW-1:0]      pf_sum;
  logic        [    PfWideW-1:0]      pf_carry;
  cplx_t                              u3_q;
  digits_t                            u_i_digits_q;
  digits_t                            u_q_digits_q;
  logic signed [      DataW-1:0]      u_i_copy_q;
  digits_t                            u_q_digits_copy_q;

  // The normalized sample u and its digits take stages 1 to 3. The caller
  // recodes the gain of state_in ahead of its register, so that gain_digits
  // drive the rows of the gain products straight.
  tqm_car_fd_norm u_norm (
      .clk              (clk),
      .y                (y),
      .gain_digits      (gain_digits),
      .shift            (state_in.shift),
      .u_q              (u3_q),
      .u_i_digits_q     (u_i_digits_q),
      .u_q_digits_q     (u_q_digits_q),
      .u_i_copy_q       (u_i_copy_q),
      .u_q_digits_copy_q(u_q_digits_copy_q)
  );

  // Products in carry-save form, added in stage 2
  tqm_booth #(
      .Width(DataW)
  ) u_y_i_digits (
      .value (y.i),
      .negate(1'b0),
      .digits(y_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_y_q_digits (
      .value (y.q),
      .negate(1'b0),
      .digits(y_q_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_yy_i (
      .x     (y.i),
      .digits(y_i_digits),
      .sum   (yy_i.sum),
      .carry (yy_i.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_yy_q (
      .x     (y.q),
      .digits(y_q_digits),
      .sum   (yy_q.sum),
      .carry (yy_q.carry)
  );

  // Frequency product in carry-save form, wide enough that its shifted words
  // and the carry out of their low bits give pf >>> 8 exactly
  tqm_booth #(
      .Width(FdScaleW + 1)
  ) u_scale_digits (
      .value ({1'b0, fd_scale(qam)}),
      .negate(1'b0),
      .digits(scale_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(ScaleDigits),
      .Width (PfWideW)
  ) u_pf (
      .x     (state_in.pfreq),
      .digits(scale_digits),
      .sum   (pf_sum),
      .carry (pf_carry)
  );

  // Coherence average, the subtrahend as ~value + 1
  logic [FdCohW-1:0] coh_sum;
  logic [FdCohW-1:0] coh_carry;
  logic [FdCohW-1:0] coh_next;

  tqm_csa #(
      .Width(FdCohW),
      .Terms(3)
  ) u_coh_csa (
      .terms({state_in.coh, ~(state_in.coh >>> FdCohShift), FdCohW'(state_in.pcoh)}),
      .sum  (coh_sum),
      .carry(coh_carry)
  );

  tqm_add_split #(
      .Width(FdCohW)
  ) u_coh_add (
      .a       (coh_sum),
      .b       (coh_carry),
      .carry_in(1'b1),
      .sum     (coh_next)
  );

  always_ff @(posedge clk) begin
    yy_i_q     <= yy_i;
    yy_q_q     <= yy_q;
    pf_sum_q   <= pf_sum;
    pf_carry_q <= pf_carry;
    coh1_q     <= signed'(coh_next);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: averages
  // ---------------------------------------------------------------------------
  logic        [  Mag2W-1:0] m2y2_q;
  logic signed [FdFreqW-1:0] freq2_q;
  logic signed [ FdCohW-1:0] coh2_q;
  logic                      hit2_q;

  pair_t                     m2y2_pair;
  // The sum of two squares stays below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                     m2y2_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_csa #(
      .Width(WideW),
      .Terms(4)
  ) u_m2y2_csa (
      .terms({yy_i_q, yy_q_q}),
      .sum  (m2y2_pair.sum),
      .carry(m2y2_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_m2y2_add (
      .a       (m2y2_pair.sum),
      .b       (m2y2_pair.carry),
      .carry_in(1'b0),
      .sum     (m2y2_sum)
  );

  // Frequency average, with the carry out of the low bits of pf
  logic [  PfShift:0] pf_low;
  logic [FdFreqW-1:0] freq_sum;
  logic [FdFreqW-1:0] freq_carry;
  logic [FdFreqW-1:0] freq_next;

  assign pf_low = {1'b0, pf_sum_q[PfShift-1:0]} + {1'b0, pf_carry_q[PfShift-1:0]};

  tqm_csa #(
      .Width(FdFreqW),
      .Terms(5)
  ) u_freq_csa (
      .terms({
        state_q[1].freq,
        ~(state_q[1].freq >>> FdFrqShift),
        pf_sum_q[PfWideW-1:PfShift],
        pf_carry_q[PfWideW-1:PfShift],
        FdFreqW'(1)
      }),
      .sum(freq_sum),
      .carry(freq_carry)
  );

  tqm_add_split #(
      .Width(FdFreqW)
  ) u_freq_add (
      .a       (freq_sum),
      .b       (freq_carry),
      .carry_in(pf_low[PfShift]),
      .sum     (freq_next)
  );

  always_ff @(posedge clk) begin
    m2y2_q  <= m2y2_sum[Mag2W-1:0];
    freq2_q <= freq_next;
    coh2_q  <= coh1_q;
    hit2_q  <= $signed((FdCohW + 1)'(coh1_q)) > $signed({1'b0, fd_level(qam_q[1])});
  end

  // ---------------------------------------------------------------------------
  // Stage 3: power error, lock count
  // ---------------------------------------------------------------------------
  logic signed [     Mag2W:0] pdiff3_q;
  logic        [     Mag2W:0] pdiff;
  logic signed [ FdFreqW-1:0] freq3_q;
  logic signed [  FdCohW-1:0] coh3_q;
  logic        [FdCountW-1:0] count3_q;

  tqm_add_split #(
      .Width(Mag2W + 1)
  ) u_pdiff_add (
      .a       ({1'b0, m2y2_q}),
      .b       (~(Mag2W + 1)'(state_q[2].power)),
      .carry_in(1'b1),
      .sum     (pdiff)
  );

  always_ff @(posedge clk) begin
    pdiff3_q <= signed'(pdiff);
    freq3_q  <= freq2_q;
    coh3_q   <= coh2_q;
    if (!hit2_q) count3_q <= '0;
    else if (state_q[2].count >= FdCountW'(FdLockRun)) count3_q <= FdCountW'(FdLockRun);
    else count3_q <= state_q[2].count + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sums of the products of u, power update
  // ---------------------------------------------------------------------------
  pair_t                      vi4_q;
  pair_t                      vq4_q;
  cplx_t                      u4_q;
  digits_t                    u_i_digits4_q;
  digits_t                    u_q_digits4_q;
  logic        [FdPowerW-1:0] power4_q;
  logic signed [ FdFreqW-1:0] freq4_q;
  logic signed [  FdCohW-1:0] coh4_q;
  logic        [FdCountW-1:0] count4_q;

  digits_t                    u_q_neg_digits;
  pair_t                      vi4;
  pair_t                      vq4;

  // Each product and its rounding half go into one tree. A subtracted
  // product takes its digits with every sign flipped.
  assign u_q_neg_digits = negate_digits(u_q_digits_q);

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(2)
  ) u_vi4 (
      .x     ({u3_q.i, u3_q.q}),
      .digits({u_i_digits_q, u_q_neg_digits}),
      .addend(WideW'(1 << 11)),
      .sum   (vi4.sum),
      .carry (vi4.carry)
  );

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(1)
  ) u_vq4 (
      .x     (u_i_copy_q),
      .digits(u_q_digits_copy_q),
      .addend(WideW'(1 << 10)),
      .sum   (vq4.sum),
      .carry (vq4.carry)
  );

  // The updated power stays within 32 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Mag2W:0] power_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_add_split #(
      .Width(Mag2W + 1)
  ) u_power_add (
      .a       ((Mag2W + 1)'(state_q[3].power)),
      .b       (pdiff3_q >>> FdPowShift),
      .carry_in(1'b0),
      .sum     (power_sum)
  );

  always_ff @(posedge clk) begin
    vi4_q    <= vi4;
    vq4_q    <= vq4;
    power4_q <= power_sum[FdPowerW-1:0];
    freq4_q  <= freq3_q;
    coh4_q   <= coh3_q;
    count4_q <= count3_q;
  end

  // The ring test takes its own copy of u, so that its tree waits a stage.
  // The block is kept like the registers of u in the normalization, so that
  // no flop drives both an operand and a row.
  (* keep *)
  always_ff @(posedge clk) begin
    u4_q          <= u3_q;
    u_i_digits4_q <= u_i_digits_q;
    u_q_digits4_q <= u_q_digits_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: square of u and its digits, next normalization
  // ---------------------------------------------------------------------------
  cplx_t                      v5_q;
  logic signed [   DataW-1:0] v_i_copy5_q;
  digits_t                    v_i_digits5_q;
  digits_t                    v_q_digits5_q;
  digits_t                    v_q_digits_copy5_q;
  pair_t                      ring5_q;
  logic        [ FdGainW-1:0] gain5_q;
  logic        [FdShiftW-1:0] shift5_q;

  cplx_t                      v5;
  digits_t                    v_i_digits;
  digits_t                    v_q_digits;
  word_t                      vi_sum;
  word_t                      vq_sum;
  pair_t                      ring5;
  logic        [         4:0] lead;
  logic        [         3:0] frac;
  logic        [FdPowerW+3:0] power_ext;

  tqm_add_split #(
      .Width(WideW)
  ) u_vi_add (
      .a       (vi4_q.sum),
      .b       (vi4_q.carry),
      .carry_in(1'b0),
      .sum     (vi_sum)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_vq_add (
      .a       (vq4_q.sum),
      .b       (vq4_q.carry),
      .carry_in(1'b0),
      .sum     (vq_sum)
  );

  // Ring test mag2(u) >= T_f as the sign of mag2(u) - T_f, which cannot
  // overflow because mag2(u) stays below 2^31
  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(2)
  ) u_ring5 (
      .x     ({u4_q.i, u4_q.q}),
      .digits({u_i_digits4_q, u_q_digits4_q}),
      .addend(-WideW'(fd_ring(qam_q[4]))),
      .sum   (ring5.sum),
      .carry (ring5.carry)
  );

  assign v5.i = sat16($signed(vi_sum) >>> 12);
  assign v5.q = sat16($signed(vq_sum) >>> 11);

  // v is recoded here, so that stage 6 starts from registered digits
  tqm_booth #(
      .Width(DataW)
  ) u_v_i_digits (
      .value (v5.i),
      .negate(1'b0),
      .digits(v_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_v_q_digits (
      .value (v5.q),
      .negate(1'b0),
      .digits(v_q_digits)
  );

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < FdPowerW; bit_index++) begin
      if (power4_q[bit_index]) lead = 5'(bit_index);
    end
    power_ext = {power4_q, 4'b0000};
    frac      = power_ext[6'(lead)+:4];
  end

  // Kept like the registers of u, so that each register of v drives one
  // operand or the rows of one tree.
  (* keep *)
  always_ff @(posedge clk) begin
    v5_q               <= v5;
    v_i_digits5_q      <= v_i_digits;
    v_q_digits5_q      <= v_q_digits;
    // Copies for wq
    v_i_copy5_q        <= v5.i;
    v_q_digits_copy5_q <= v_q_digits;
  end

  always_ff @(posedge clk) begin
    ring5_q  <= ring5;
    gain5_q  <= fd_rsqrt(lead[0], frac);
    shift5_q <= FdShiftW'(lead[4:1]) + FdShiftW'(FdNormBase);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sums of the fourth-power products, ring test
  // ---------------------------------------------------------------------------
  pair_t   wi6_q;
  pair_t   wq6_q;
  logic    outer6_q;
  word_t   ring_sum;
  digits_t v_q_neg_digits;
  pair_t   wi6;
  pair_t   wq6;

  assign v_q_neg_digits = negate_digits(v_q_digits5_q);

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(2)
  ) u_wi6 (
      .x     ({v5_q.i, v5_q.q}),
      .digits({v_i_digits5_q, v_q_neg_digits}),
      .addend(WideW'(1 << 12)),
      .sum   (wi6.sum),
      .carry (wi6.carry)
  );

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(1)
  ) u_wq6 (
      .x     (v_i_copy5_q),
      .digits(v_q_digits_copy5_q),
      .addend(WideW'(1 << 11)),
      .sum   (wq6.sum),
      .carry (wq6.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_ring_add (
      .a       (ring5_q.sum),
      .b       (ring5_q.carry),
      .carry_in(1'b0),
      .sum     (ring_sum)
  );

  always_ff @(posedge clk) begin
    wi6_q    <= wi6;
    wq6_q    <= wq6;
    outer6_q <= !ring_sum[WideW-1];
  end

  // ---------------------------------------------------------------------------
  // Stage 7: fourth power of the outer points
  // ---------------------------------------------------------------------------
  cplx_t w7_q;
  word_t wi_sum;
  word_t wq_sum;

  tqm_add_split #(
      .Width(WideW)
  ) u_wi_add (
      .a       (wi6_q.sum),
      .b       (wi6_q.carry),
      .carry_in(1'b0),
      .sum     (wi_sum)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_wq_add (
      .a       (wq6_q.sum),
      .b       (wq6_q.carry),
      .carry_in(1'b0),
      .sum     (wq_sum)
  );

  always_ff @(posedge clk) begin
    if (outer6_q) begin
      w7_q.i <= sat16($signed(wi_sum) >>> 13);
      w7_q.q <= sat16($signed(wq_sum) >>> 12);
    end else begin
      w7_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: correlation with the previous symbol
  // ---------------------------------------------------------------------------
  localparam word_t CorrHalf = WideW'(1) << 11;

  digits_t wprev_i_digits;
  digits_t wprev_q_digits;
  digits_t wprev_i_digits_q;
  digits_t wprev_q_digits_q;
  digits_t wprev_q_neg_digits;
  pair_t   pfreq8;
  pair_t   pcoh8;
  pair_t   pfreq8_q;
  pair_t   pcoh8_q;
  cplx_t   w8_q;

  // The stored sample is recoded in stage 7, so that w only enters the rows
  tqm_booth #(
      .Width(DataW)
  ) u_wprev_i_digits (
      .value (state_q[6].wprev.i),
      .negate(1'b0),
      .digits(wprev_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_wprev_q_digits (
      .value (state_q[6].wprev.q),
      .negate(1'b0),
      .digits(wprev_q_digits)
  );

  always_ff @(posedge clk) begin
    wprev_i_digits_q <= wprev_i_digits;
    wprev_q_digits_q <= wprev_q_digits;
  end

  assign wprev_q_neg_digits = negate_digits(wprev_q_digits_q);

  // Correlation sums with the rounding half
  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(2)
  ) u_pfreq8 (
      .x     ({w7_q.q, w7_q.i}),
      .digits({wprev_i_digits_q, wprev_q_neg_digits}),
      .addend(CorrHalf),
      .sum   (pfreq8.sum),
      .carry (pfreq8.carry)
  );

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (WideW),
      .Products(2)
  ) u_pcoh8 (
      .x     ({w7_q.i, w7_q.q}),
      .digits({wprev_i_digits_q, wprev_q_digits_q}),
      .addend(CorrHalf),
      .sum   (pcoh8.sum),
      .carry (pcoh8.carry)
  );

  always_ff @(posedge clk) begin
    pfreq8_q <= pfreq8;
    pcoh8_q  <= pcoh8;
    w8_q     <= w7_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: next state and outputs
  // ---------------------------------------------------------------------------
  fd_state_t                  next;
  fd_state_t                  held;

  // Stage registers of the averages travel beside the state pipe.
  logic signed [ FdFreqW-1:0] freq_q [5:8];
  logic signed [  FdCohW-1:0] coh_q  [5:8];
  logic        [FdCountW-1:0] count_q[5:8];
  logic        [FdPowerW-1:0] power_q[5:8];
  logic        [ FdGainW-1:0] gain_q [6:8];
  logic        [FdShiftW-1:0] shift_q[6:8];

  always_ff @(posedge clk) begin
    freq_q[5]  <= freq4_q;
    coh_q[5]   <= coh4_q;
    count_q[5] <= count4_q;
    power_q[5] <= power4_q;
    gain_q[6]  <= gain5_q;
    shift_q[6] <= shift5_q;
    for (int stage = 6; stage <= 8; stage++) begin
      freq_q[stage]  <= freq_q[stage-1];
      coh_q[stage]   <= coh_q[stage-1];
      count_q[stage] <= count_q[stage-1];
      power_q[stage] <= power_q[stage-1];
    end
    for (int stage = 7; stage <= 8; stage++) begin
      gain_q[stage]  <= gain_q[stage-1];
      shift_q[stage] <= shift_q[stage-1];
    end
  end

  word_t pfreq_sum;
  word_t pcoh_sum;

  tqm_add_split #(
      .Width(WideW)
  ) u_pfreq_add (
      .a       (pfreq8_q.sum),
      .b       (pfreq8_q.carry),
      .carry_in(1'b0),
      .sum     (pfreq_sum)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_pcoh_add (
      .a       (pcoh8_q.sum),
      .b       (pcoh8_q.carry),
      .carry_in(1'b0),
      .sum     (pcoh_sum)
  );

  always_comb begin
    next       = state_q[8];
    next.wprev = w8_q;
    next.pfreq = sat16($signed(pfreq_sum) >>> 12);
    next.pcoh  = sat16($signed(pcoh_sum) >>> 12);
    next.power = power_q[8];
    next.gain  = gain_q[8];
    next.shift = shift_q[8];
    next.freq  = freq_q[8];
    next.coh   = coh_q[8];
    next.count = count_q[8];
    held       = state_q[8];
  end

  function automatic logic signed [FdErrW-1:0] sat_err(input logic signed [FdFreqW-1:0] freq);
    if (freq > FdFreqW'(32767)) return 16'sh7fff;
    if (freq < -FdFreqW'(32768)) return 16'sh8000;
    return FdErrW'(freq);
  endfunction

  always_ff @(posedge clk) begin
    if (clear_q[LFd-1]) begin
      state_out <= fd_state_reset();
      fd_err    <= '0;
      fd_lock   <= 1'b0;
    end else if (hold_q[LFd-1]) begin
      state_out <= held;
      fd_err    <= sat_err(held.freq);
      fd_lock   <= held.count == FdCountW'(FdLockRun);
    end else begin
      state_out <= next;
      fd_err    <= sat_err(next.freq);
      fd_lock   <= next.count == FdCountW'(FdLockRun);
    end
  end

  assign out_valid = valid_q[LFd];

endmodule
