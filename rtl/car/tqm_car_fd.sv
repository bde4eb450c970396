// =============================================================================
// tqm_car_fd.sv : carrier frequency detector
// =============================================================================

module tqm_car_fd
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  fd_state_t                state_in,
    input  cplx_t                    y,
    input  qam_e                     qam,
    input  logic                     clear,
    input  logic                     hold,
    output logic                     out_valid,
    output fd_state_t                state_out,
    output logic signed [FdErrW-1:0] fd_err,
    output logic                     fd_lock
);

  localparam int unsigned ProdW = 32;
  localparam int unsigned WideW = 34;
  localparam int unsigned Mag2W = 2 * DataW + 1;
  localparam int unsigned Digits = (DataW + 1) / 2;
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

  // The normalized sample u and its digits take stages 1 to 3
  tqm_car_fd_norm u_norm (
      .clk         (clk),
      .y           (y),
      .gain        (state_in.gain),
      .shift       (state_in.shift),
      .u_q         (u3_q),
      .u_i_digits_q(u_i_digits_q),
      .u_q_digits_q(u_q_digits_q)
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

  always_ff @(posedge clk) begin
    yy_i_q     <= yy_i;
    yy_q_q     <= yy_q;
    pf_sum_q   <= pf_sum;
    pf_carry_q <= pf_carry;
    coh1_q     <= state_in.coh - (state_in.coh >>> FdCohShift) + FdCohW'(state_in.pcoh);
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
  logic signed [ FdFreqW-1:0] freq3_q;
  logic signed [  FdCohW-1:0] coh3_q;
  logic        [FdCountW-1:0] count3_q;

  always_ff @(posedge clk) begin
    pdiff3_q <= $signed({1'b0, m2y2_q}) - $signed((Mag2W + 1)'(state_q[2].power));
    freq3_q  <= freq2_q;
    coh3_q   <= coh2_q;
    if (!hit2_q) count3_q <= '0;
    else if (state_q[2].count >= FdCountW'(FdLockRun)) count3_q <= FdCountW'(FdLockRun);
    else count3_q <= state_q[2].count + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: products of u, power update
  // ---------------------------------------------------------------------------
  pair_t                      uii4_q;
  pair_t                      uqq4_q;
  pair_t                      uiq4_q;
  logic        [FdPowerW-1:0] power4_q;
  logic signed [ FdFreqW-1:0] freq4_q;
  logic signed [  FdCohW-1:0] coh4_q;
  logic        [FdCountW-1:0] count4_q;

  pair_t                      uii4;
  pair_t                      uqq4;
  pair_t                      uiq4;

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_uii4 (
      .x     (u3_q.i),
      .digits(u_i_digits_q),
      .sum   (uii4.sum),
      .carry (uii4.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_uqq4 (
      .x     (u3_q.q),
      .digits(u_q_digits_q),
      .sum   (uqq4.sum),
      .carry (uqq4.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_uiq4 (
      .x     (u3_q.i),
      .digits(u_q_digits_q),
      .sum   (uiq4.sum),
      .carry (uiq4.carry)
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
    uii4_q   <= uii4;
    uqq4_q   <= uqq4;
    uiq4_q   <= uiq4;
    power4_q <= power_sum[FdPowerW-1:0];
    freq4_q  <= freq3_q;
    coh4_q   <= coh3_q;
    count4_q <= count3_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: square of u, next normalization
  // ---------------------------------------------------------------------------
  cplx_t                v5_q;
  logic  [     ProdW:0] m2u5_q;
  logic  [ FdGainW-1:0] gain5_q;
  logic  [FdShiftW-1:0] shift5_q;

  pair_t                vi_pair;
  pair_t                vq_pair;
  pair_t                m2u_pair;
  word_t                vi_sum;
  word_t                vq_sum;
  // The sum of two squares stays below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                m2u_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [         4:0] lead;
  logic  [         3:0] frac;
  logic  [FdPowerW+3:0] power_ext;

  // Rounded difference, the subtrahend as ~sum + ~carry + 2
  tqm_csa #(
      .Width(WideW),
      .Terms(5)
  ) u_vi_csa (
      .terms({uii4_q, ~uqq4_q.sum, ~uqq4_q.carry, WideW'((1 << 11) + 2)}),
      .sum  (vi_pair.sum),
      .carry(vi_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_vi_add (
      .a       (vi_pair.sum),
      .b       (vi_pair.carry),
      .carry_in(1'b0),
      .sum     (vi_sum)
  );

  tqm_csa #(
      .Width(WideW),
      .Terms(3)
  ) u_vq_csa (
      .terms({uiq4_q, WideW'(1 << 10)}),
      .sum  (vq_pair.sum),
      .carry(vq_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_vq_add (
      .a       (vq_pair.sum),
      .b       (vq_pair.carry),
      .carry_in(1'b0),
      .sum     (vq_sum)
  );

  tqm_csa #(
      .Width(WideW),
      .Terms(4)
  ) u_m2u_csa (
      .terms({uii4_q, uqq4_q}),
      .sum  (m2u_pair.sum),
      .carry(m2u_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_m2u_add (
      .a       (m2u_pair.sum),
      .b       (m2u_pair.carry),
      .carry_in(1'b0),
      .sum     (m2u_sum)
  );

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < FdPowerW; bit_index++) begin
      if (power4_q[bit_index]) lead = 5'(bit_index);
    end
    power_ext = {power4_q, 4'b0000};
    frac      = power_ext[6'(lead)+:4];
  end

  always_ff @(posedge clk) begin
    v5_q.i   <= sat16($signed(vi_sum) >>> 12);
    v5_q.q   <= sat16($signed(vq_sum) >>> 11);
    m2u5_q   <= m2u_sum[ProdW:0];
    gain5_q  <= fd_rsqrt(lead[0], frac);
    shift5_q <= FdShiftW'(lead[4:1]) + FdShiftW'(FdNormBase);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: fourth-power products, ring test
  // ---------------------------------------------------------------------------
  pair_t   vii6_q;
  pair_t   vqq6_q;
  pair_t   viq6_q;
  logic    outer6_q;
  digits_t v_i_digits;
  digits_t v_q_digits;
  pair_t   vii6;
  pair_t   vqq6;
  pair_t   viq6;

  tqm_booth #(
      .Width(DataW)
  ) u_v_i_digits (
      .value (v5_q.i),
      .negate(1'b0),
      .digits(v_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_v_q_digits (
      .value (v5_q.q),
      .negate(1'b0),
      .digits(v_q_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_vii6 (
      .x     (v5_q.i),
      .digits(v_i_digits),
      .sum   (vii6.sum),
      .carry (vii6.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_vqq6 (
      .x     (v5_q.q),
      .digits(v_q_digits),
      .sum   (vqq6.sum),
      .carry (vqq6.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_viq6 (
      .x     (v5_q.i),
      .digits(v_q_digits),
      .sum   (viq6.sum),
      .carry (viq6.carry)
  );

  always_ff @(posedge clk) begin
    vii6_q   <= vii6;
    vqq6_q   <= vqq6;
    viq6_q   <= viq6;
    outer6_q <= m2u5_q >= (ProdW + 1)'(fd_ring(qam_q[5]));
  end

  // ---------------------------------------------------------------------------
  // Stage 7: fourth power of the outer points
  // ---------------------------------------------------------------------------
  cplx_t w7_q;
  pair_t wi_pair;
  pair_t wq_pair;
  word_t wi_sum;
  word_t wq_sum;

  tqm_csa #(
      .Width(WideW),
      .Terms(5)
  ) u_wi_csa (
      .terms({vii6_q, ~vqq6_q.sum, ~vqq6_q.carry, WideW'((1 << 12) + 2)}),
      .sum  (wi_pair.sum),
      .carry(wi_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_wi_add (
      .a       (wi_pair.sum),
      .b       (wi_pair.carry),
      .carry_in(1'b0),
      .sum     (wi_sum)
  );

  tqm_csa #(
      .Width(WideW),
      .Terms(3)
  ) u_wq_csa (
      .terms({viq6_q, WideW'(1 << 11)}),
      .sum  (wq_pair.sum),
      .carry(wq_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_wq_add (
      .a       (wq_pair.sum),
      .b       (wq_pair.carry),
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
  digits_t wprev_i_digits;
  digits_t wprev_q_digits;
  digits_t wprev_i_digits_q;
  digits_t wprev_q_digits_q;
  pair_t   qi8;
  pair_t   iq8;
  pair_t   ii8;
  pair_t   qq8;
  pair_t   qi8_q;
  pair_t   iq8_q;
  pair_t   ii8_q;
  pair_t   qq8_q;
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

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_qi8 (
      .x     (w7_q.q),
      .digits(wprev_i_digits_q),
      .sum   (qi8.sum),
      .carry (qi8.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_iq8 (
      .x     (w7_q.i),
      .digits(wprev_q_digits_q),
      .sum   (iq8.sum),
      .carry (iq8.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_ii8 (
      .x     (w7_q.i),
      .digits(wprev_i_digits_q),
      .sum   (ii8.sum),
      .carry (ii8.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (WideW)
  ) u_qq8 (
      .x     (w7_q.q),
      .digits(wprev_q_digits_q),
      .sum   (qq8.sum),
      .carry (qq8.carry)
  );

  always_ff @(posedge clk) begin
    qi8_q <= qi8;
    iq8_q <= iq8;
    ii8_q <= ii8;
    qq8_q <= qq8;
    w8_q  <= w7_q;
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

  // Correlation sums with the rounding half, the subtrahend as ~sum + ~carry + 2
  localparam word_t CorrHalf = WideW'(1) << 11;

  pair_t pfreq_pair;
  pair_t pcoh_pair;
  word_t pfreq_sum;
  word_t pcoh_sum;

  tqm_csa #(
      .Width(WideW),
      .Terms(5)
  ) u_pfreq_csa (
      .terms({qi8_q, ~iq8_q.sum, ~iq8_q.carry, CorrHalf + WideW'(2)}),
      .sum  (pfreq_pair.sum),
      .carry(pfreq_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_pfreq_add (
      .a       (pfreq_pair.sum),
      .b       (pfreq_pair.carry),
      .carry_in(1'b0),
      .sum     (pfreq_sum)
  );

  tqm_csa #(
      .Width(WideW),
      .Terms(5)
  ) u_pcoh_csa (
      .terms({ii8_q, qq8_q, CorrHalf}),
      .sum  (pcoh_pair.sum),
      .carry(pcoh_pair.carry)
  );

  tqm_add_split #(
      .Width(WideW)
  ) u_pcoh_add (
      .a       (pcoh_pair.sum),
      .b       (pcoh_pair.carry),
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
