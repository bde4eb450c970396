// =============================================================================
// tqm_car_mix.sv : coarse carrier mixer on the buffer read side
// =============================================================================

module tqm_car_mix
  import tqm_pkg::*;
  import tqm_car_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tqm_slot_if.dst   slot,
          tqm_win_if.mix    win,
          tqm_mixwin_if.src mixwin,
          tqm_need_if.dst   need,
          tqm_coarse_if.dst coarse
);

  localparam int unsigned WinSmp = 4;
  localparam int unsigned ProdW = InW + TrigW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned Digits = InW / 2;

  localparam logic [PhaseAccW-1:0] IdxRound = PhaseAccW'(1 << (PhaseAccW - PhaseIdxW - 1));
  localparam logic signed [SumW-1:0] MixRound = SumW'(1 << (TrigShift - 1));

  localparam int unsigned TBaseRd = TWinMid;
  localparam int unsigned TBaseWr = TNeed + 1;
  localparam int unsigned SBase = stage_at(TBaseRd);
  localparam int unsigned SNeed = stage_at(TNeed);
  localparam int unsigned SCoarse = stage_at(TCoarse);
  localparam int unsigned MixStages = SCoarse + 1;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A sum in carry-save form
  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } pair_t;

  typedef struct packed {
    logic           valid;
    logic [ChW-1:0] ch;
    logic           init;
  } mix_slot_t;

  // ---------------------------------------------------------------------------
  // Slot phase and stages
  // ---------------------------------------------------------------------------
  logic      [PhaseW-1:0] phase_q;
  logic                   shift;
  mix_slot_t              stage_q [MixStages];

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else if (slot.valid) phase_q <= PhaseW'(1);
    else phase_q <= phase_q + PhaseW'(1);
  end

  assign shift = slot.valid || phase_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < MixStages; k++) stage_q[k] <= '0;
    end else if (shift) begin
      stage_q[0] <= '{valid: slot.valid, ch: slot.slot.ch, init: slot.slot.init};
      for (int k = 1; k < MixStages; k++) stage_q[k] <= stage_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Channel words
  // ---------------------------------------------------------------------------
  logic        [PhaseAccW-1:0] theta_base  [NumCh];
  logic signed [PhaseAccW-1:0] freq        [NumCh];

  logic        [PhaseAccW-1:0] base_q;
  logic        [PhaseAccW-1:0] freq_q;
  logic        [PhaseAccW-1:0] need_base_q;
  logic        [PhaseAccW-1:0] need_freq_q;
  pair_t                       need_step_q;
  digits_t                     need_digits;
  pair_t                       need_step;
  pair_t                       theta_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t                        theta_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Words of the slot's windows
  always_ff @(posedge clk) begin
    if (phase_q == slot_phase(TBaseRd)) begin
      base_q <= stage_q[SBase].init ? '0 : theta_base[stage_q[SBase].ch];
      freq_q <= stage_q[SBase].init ? '0 : freq[stage_q[SBase].ch];
    end
  end

  // Phase advance by the samples consumed, a step in carry-save form
  tqm_booth #(
      .Width(InW)
  ) u_need_digits (
      .value (InW'(need.consumed)),
      .negate(1'b0),
      .digits(need_digits)
  );

  tqm_mul_cs #(
      .XW    (PhaseAccW + 1),
      .Digits(Digits),
      .Width (SumW)
  ) u_need_step (
      .x     ({1'b0, need_freq_q}),
      .digits(need_digits),
      .sum   (need_step.sum),
      .carry (need_step.carry)
  );

  tqm_csa #(
      .Width(SumW),
      .Terms(3)
  ) u_theta_csa (
      .terms({need_step_q, SumW'(need_base_q)}),
      .sum  (theta_pair.sum),
      .carry(theta_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_theta_add (
      .a       (theta_pair.sum),
      .b       (theta_pair.carry),
      .carry_in(1'b0),
      .sum     (theta_next)
  );

  // The frequency is read a cycle ahead of its product, which is safe because
  // it is written in phase 0 only.
  always_ff @(posedge clk) begin
    if (phase_q == slot_phase(TNeed - 1)) begin
      need_freq_q <= stage_q[SNeed].init ? '0 : freq[stage_q[SNeed].ch];
    end
    if (phase_q == slot_phase(TNeed)) begin
      need_base_q <= stage_q[SNeed].init ? '0 : theta_base[stage_q[SNeed].ch];
      need_step_q <= need_step;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[SNeed].valid && phase_q == slot_phase(TBaseWr)) begin
      theta_base[stage_q[SNeed].ch] <= PhaseAccW'(theta_next);
    end
  end

  // Frequency of the channel's next symbol
  always_ff @(posedge clk) begin
    if (stage_q[SCoarse].valid && phase_q == slot_phase(TCoarse)) begin
      freq[stage_q[SCoarse].ch] <= coarse.freq;
    end
  end

  // ---------------------------------------------------------------------------
  // Window pipeline
  // ---------------------------------------------------------------------------
  logic [LMix-1:0] valid_q;
  logic [PhaseAccW-1:0] base_rnd_q;
  pair_t step_q[WinSmp];
  logic [PhaseIdxW-1:0] index_q[WinSmp];
  smp_t smp1_q[WinSmp];
  smp_t smp2_q[WinSmp];
  digits_t ic_digits_q[WinSmp];
  digits_t qs_digits_q[WinSmp];
  digits_t qc_digits_q[WinSmp];
  digits_t is_digits_q[WinSmp];
  logic signed [TrigW-1:0] cos_mag_q[WinSmp];
  logic signed [TrigW-1:0] sin_mag_q[WinSmp];
  pair_t ic_q[WinSmp];
  pair_t qs_q[WinSmp];
  pair_t qc_q[WinSmp];
  pair_t is_neg_q[WinSmp];
  mix_t out_q[WinSmp];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LMix-2:0], win.rsp_valid};
  end

  // Sample phases. The offset is recoded once for the four samples, and
  // sample k adds k rows of the frequency to the step.
  digits_t off_digits;
  pair_t   off_step;
  pair_t   step       [WinSmp];
  pair_t   index_pair [WinSmp];
  sum_t    index_sum  [WinSmp];

  tqm_booth #(
      .Width(InW)
  ) u_off_digits (
      .value (InW'(win.rsp_off)),
      .negate(1'b0),
      .digits(off_digits)
  );

  tqm_mul_cs #(
      .XW    (PhaseAccW + 1),
      .Digits(Digits),
      .Width (SumW)
  ) u_off_step (
      .x     ({1'b0, freq_q}),
      .digits(off_digits),
      .sum   (off_step.sum),
      .carry (off_step.carry)
  );

  for (genvar k = 0; k < WinSmp; k++) begin : g_phase
    sum_t odd_row;
    sum_t twice_row;

    assign odd_row   = (k % 2 == 1) ? SumW'(freq_q) : '0;
    assign twice_row = (k / 2 == 1) ? SumW'(freq_q) << 1 : '0;

    tqm_csa #(
        .Width(SumW),
        .Terms(4)
    ) u_step_csa (
        .terms({off_step, odd_row, twice_row}),
        .sum  (step[k].sum),
        .carry(step[k].carry)
    );

    tqm_csa #(
        .Width(SumW),
        .Terms(3)
    ) u_index_csa (
        .terms({step_q[k], SumW'(base_rnd_q)}),
        .sum  (index_pair[k].sum),
        .carry(index_pair[k].carry)
    );

    tqm_add_split #(
        .Width(SumW)
    ) u_index_add (
        .a       (index_pair[k].sum),
        .b       (index_pair[k].carry),
        .carry_in(1'b0),
        .sum     (index_sum[k])
    );
  end

  always_ff @(posedge clk) begin
    base_rnd_q <= base_q + IdxRound;
    for (int k = 0; k < WinSmp; k++) begin
      step_q[k] <= step[k];
      smp1_q[k] <= win.rsp_smp[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WinSmp; k++) begin
      index_q[k] <= PhaseIdxW'(PhaseAccW'(index_sum[k]) >> (PhaseAccW - PhaseIdxW));
      smp2_q[k]  <= smp1_q[k];
    end
  end

  // Table lookups
  for (genvar k = 0; k < WinSmp; k++) begin : g_trig
    tqm_sincos #(
        .Magnitude(1'b1)
    ) u_sincos (
        .clk  (clk),
        .index(index_q[k]),
        .cos_q(cos_mag_q[k]),
        .sin_q(sin_mag_q[k])
    );
  end

  // The tables give magnitudes, and the quadrant signs go into the sample
  // digits, which are recoded while the tables are read. The digits of the
  // sine product of I carry its subtraction as well.
  digits_t ic_digits [WinSmp];
  digits_t qs_digits [WinSmp];
  digits_t qc_digits [WinSmp];
  digits_t is_digits [WinSmp];
  pair_t   ic        [WinSmp];
  pair_t   qs        [WinSmp];
  pair_t   qc        [WinSmp];
  pair_t   is_neg    [WinSmp];
  pair_t   out_i_pair[WinSmp];
  pair_t   out_q_pair[WinSmp];
  sum_t    out_i_sum [WinSmp];
  sum_t    out_q_sum [WinSmp];

  for (genvar k = 0; k < WinSmp; k++) begin : g_rotate
    logic [1:0] quadrant;
    logic       cos_neg;
    logic       sin_neg;

    assign quadrant = index_q[k][PhaseIdxW-1-:2];
    assign cos_neg  = quadrant[1] ^ quadrant[0];
    assign sin_neg  = quadrant[1];

    // Sample digits
    tqm_booth #(
        .Width(InW)
    ) u_ic_digits (
        .value (smp2_q[k].i),
        .negate(cos_neg),
        .digits(ic_digits[k])
    );

    tqm_booth #(
        .Width(InW)
    ) u_qs_digits (
        .value (smp2_q[k].q),
        .negate(sin_neg),
        .digits(qs_digits[k])
    );

    tqm_booth #(
        .Width(InW)
    ) u_qc_digits (
        .value (smp2_q[k].q),
        .negate(cos_neg),
        .digits(qc_digits[k])
    );

    tqm_booth #(
        .Width(InW)
    ) u_is_digits (
        .value (smp2_q[k].i),
        .negate(!sin_neg),
        .digits(is_digits[k])
    );

    // Rotation by exp(-j 2 pi theta), products in carry-save form
    tqm_mul_cs #(
        .XW    (TrigW),
        .Digits(Digits),
        .Width (SumW)
    ) u_ic (
        .x     (cos_mag_q[k]),
        .digits(ic_digits_q[k]),
        .sum   (ic[k].sum),
        .carry (ic[k].carry)
    );

    tqm_mul_cs #(
        .XW    (TrigW),
        .Digits(Digits),
        .Width (SumW)
    ) u_qs (
        .x     (sin_mag_q[k]),
        .digits(qs_digits_q[k]),
        .sum   (qs[k].sum),
        .carry (qs[k].carry)
    );

    tqm_mul_cs #(
        .XW    (TrigW),
        .Digits(Digits),
        .Width (SumW)
    ) u_qc (
        .x     (cos_mag_q[k]),
        .digits(qc_digits_q[k]),
        .sum   (qc[k].sum),
        .carry (qc[k].carry)
    );

    tqm_mul_cs #(
        .XW    (TrigW),
        .Digits(Digits),
        .Width (SumW)
    ) u_is_neg (
        .x     (sin_mag_q[k]),
        .digits(is_digits_q[k]),
        .sum   (is_neg[k].sum),
        .carry (is_neg[k].carry)
    );

    // Two products and the rounding constant
    tqm_csa #(
        .Width(SumW),
        .Terms(5)
    ) u_out_i_csa (
        .terms({ic_q[k], qs_q[k], MixRound}),
        .sum  (out_i_pair[k].sum),
        .carry(out_i_pair[k].carry)
    );

    tqm_csa #(
        .Width(SumW),
        .Terms(5)
    ) u_out_q_csa (
        .terms({qc_q[k], is_neg_q[k], MixRound}),
        .sum  (out_q_pair[k].sum),
        .carry(out_q_pair[k].carry)
    );

    tqm_add_split #(
        .Width(SumW)
    ) u_out_i_add (
        .a       (out_i_pair[k].sum),
        .b       (out_i_pair[k].carry),
        .carry_in(1'b0),
        .sum     (out_i_sum[k])
    );

    tqm_add_split #(
        .Width(SumW)
    ) u_out_q_add (
        .a       (out_q_pair[k].sum),
        .b       (out_q_pair[k].carry),
        .carry_in(1'b0),
        .sum     (out_q_sum[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WinSmp; k++) begin
      ic_digits_q[k] <= ic_digits[k];
      qs_digits_q[k] <= qs_digits[k];
      qc_digits_q[k] <= qc_digits[k];
      is_digits_q[k] <= is_digits[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WinSmp; k++) begin
      ic_q[k]     <= ic[k];
      qs_q[k]     <= qs[k];
      qc_q[k]     <= qc[k];
      is_neg_q[k] <= is_neg[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WinSmp; k++) begin
      out_q[k].i <= mix_sat(out_i_sum[k]);
      out_q[k].q <= mix_sat(out_q_sum[k]);
    end
  end

  function automatic logic signed [MixW-1:0] mix_sat(input logic signed [SumW-1:0] sum);
    logic signed [SumW-TrigShift-1:0] scaled;
    scaled = (SumW - TrigShift)'(sum >>> TrigShift);
    if (scaled > (SumW - TrigShift)'((1 << (MixW - 1)) - 1)) return {1'b0, {(MixW - 1) {1'b1}}};
    if (scaled < -(SumW - TrigShift)'(1 << (MixW - 1))) return {1'b1, {(MixW - 1) {1'b0}}};
    return MixW'(scaled);
  endfunction

  assign mixwin.valid = valid_q[LMix-1];
  for (genvar k = 0; k < WinSmp; k++) begin : g_out
    assign mixwin.smp[k] = out_q[k];
  end

endmodule
