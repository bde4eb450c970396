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
  localparam int unsigned PfW = DataW + FdScaleW + 1;
  localparam int unsigned Mag2W = 2 * DataW + 1;

  function automatic logic signed [DataW-1:0] rsat16(input logic signed [WideW-1:0] value,
                                                     input int unsigned shift);
    logic signed [WideW-1:0] rounded;
    rounded = (value + (WideW'(1) <<< (shift - 1))) >>> shift;
    if (rounded > WideW'(32767)) return 16'sh7fff;
    if (rounded < -WideW'(32768)) return 16'sh8000;
    return DataW'(rounded);
  endfunction

  function automatic logic signed [DataW-1:0] rsat16_var(input logic signed [ProdW-1:0] value,
                                                         input logic [FdShiftW-1:0] shift);
    logic signed [WideW-1:0] rounded;
    rounded = (WideW'(value) + (WideW'(1) <<< (shift - 1))) >>> shift;
    if (rounded > WideW'(32767)) return 16'sh7fff;
    if (rounded < -WideW'(32768)) return 16'sh8000;
    return DataW'(rounded);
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
  // Stage 1: normalizing products, pending terms
  // ---------------------------------------------------------------------------
  logic signed [ ProdW-1:0] yr_i_q;
  logic signed [ ProdW-1:0] yr_q_q;
  logic        [ ProdW-1:0] yy_i_q;
  logic        [ ProdW-1:0] yy_q_q;
  logic signed [   PfW-1:0] pf_q;
  logic signed [FdCohW-1:0] coh1_q;

  always_ff @(posedge clk) begin
    yr_i_q <= y.i * $signed({1'b0, state_in.gain});
    yr_q_q <= y.q * $signed({1'b0, state_in.gain});
    yy_i_q <= ProdW'(y.i * y.i);
    yy_q_q <= ProdW'(y.q * y.q);
    pf_q   <= state_in.pfreq * $signed({1'b0, fd_scale(qam)});
    coh1_q <= state_in.coh - (state_in.coh >>> FdCohShift) + FdCohW'(state_in.pcoh);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalized sample, averages
  // ---------------------------------------------------------------------------
  cplx_t                     u2_q;
  logic        [  Mag2W-1:0] m2y2_q;
  logic signed [FdFreqW-1:0] freq2_q;
  logic signed [ FdCohW-1:0] coh2_q;
  logic                      hit2_q;

  always_ff @(posedge clk) begin
    u2_q.i  <= rsat16_var(yr_i_q, state_q[1].shift);
    u2_q.q  <= rsat16_var(yr_q_q, state_q[1].shift);
    m2y2_q  <= Mag2W'(yy_i_q) + Mag2W'(yy_q_q);
    freq2_q <= state_q[1].freq - (state_q[1].freq >>> FdFrqShift) + FdFreqW'(pf_q >>> 8);
    coh2_q  <= coh1_q;
    hit2_q  <= $signed((FdCohW + 1)'(coh1_q)) > $signed({1'b0, fd_level(qam_q[1])});
  end

  // ---------------------------------------------------------------------------
  // Stage 3: squares, power error, lock count
  // ---------------------------------------------------------------------------
  logic signed [   ProdW-1:0] uii3_q;
  logic signed [   ProdW-1:0] uqq3_q;
  logic signed [   ProdW-1:0] uiq3_q;
  logic signed [     Mag2W:0] pdiff3_q;
  logic signed [ FdFreqW-1:0] freq3_q;
  logic signed [  FdCohW-1:0] coh3_q;
  logic        [FdCountW-1:0] count3_q;

  always_ff @(posedge clk) begin
    uii3_q   <= u2_q.i * u2_q.i;
    uqq3_q   <= u2_q.q * u2_q.q;
    uiq3_q   <= u2_q.i * u2_q.q;
    pdiff3_q <= $signed({1'b0, m2y2_q}) - $signed((Mag2W + 1)'(state_q[2].power));
    freq3_q  <= freq2_q;
    coh3_q   <= coh2_q;
    if (!hit2_q) count3_q <= '0;
    else if (state_q[2].count >= FdCountW'(FdLockRun)) count3_q <= FdCountW'(FdLockRun);
    else count3_q <= state_q[2].count + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: square of u, power update
  // ---------------------------------------------------------------------------
  cplx_t                      v4_q;
  logic        [     ProdW:0] m2u4_q;
  logic        [FdPowerW-1:0] power4_q;
  logic signed [ FdFreqW-1:0] freq4_q;
  logic signed [  FdCohW-1:0] coh4_q;
  logic        [FdCountW-1:0] count4_q;

  always_ff @(posedge clk) begin
    v4_q.i   <= rsat16(WideW'(uii3_q) - WideW'(uqq3_q), 12);
    v4_q.q   <= rsat16(WideW'(uiq3_q), 11);
    m2u4_q   <= (ProdW + 1)'(unsigned'(uii3_q)) + (ProdW + 1)'(unsigned'(uqq3_q));
    power4_q <= FdPowerW'($signed((Mag2W + 1)'(state_q[3].power)) + (pdiff3_q >>> FdPowShift));
    freq4_q  <= freq3_q;
    coh4_q   <= coh3_q;
    count4_q <= count3_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: fourth-power products, ring test, next normalization
  // ---------------------------------------------------------------------------
  logic signed [   ProdW-1:0] vii5_q;
  logic signed [   ProdW-1:0] vqq5_q;
  logic signed [   ProdW-1:0] viq5_q;
  logic                       outer5_q;
  logic        [ FdGainW-1:0] gain5_q;
  logic        [FdShiftW-1:0] shift5_q;
  logic        [         4:0] lead;
  logic        [         3:0] frac;
  logic        [FdPowerW+3:0] power_ext;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < FdPowerW; bit_index++) begin
      if (power4_q[bit_index]) lead = 5'(bit_index);
    end
    power_ext = {power4_q, 4'b0000};
    frac      = power_ext[6'(lead)+:4];
  end

  always_ff @(posedge clk) begin
    vii5_q   <= v4_q.i * v4_q.i;
    vqq5_q   <= v4_q.q * v4_q.q;
    viq5_q   <= v4_q.i * v4_q.q;
    outer5_q <= m2u4_q >= (ProdW + 1)'(fd_ring(qam_q[4]));
    gain5_q  <= fd_rsqrt(lead[0], frac);
    shift5_q <= FdShiftW'(lead[4:1]) + FdShiftW'(FdNormBase);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: fourth power of the outer points
  // ---------------------------------------------------------------------------
  cplx_t w6_q;

  always_ff @(posedge clk) begin
    if (outer5_q) begin
      w6_q.i <= rsat16(WideW'(vii5_q) - WideW'(vqq5_q), 13);
      w6_q.q <= rsat16(WideW'(viq5_q), 12);
    end else begin
      w6_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: correlation with the previous symbol
  // ---------------------------------------------------------------------------
  logic signed [ProdW-1:0] qi7_q;
  logic signed [ProdW-1:0] iq7_q;
  logic signed [ProdW-1:0] ii7_q;
  logic signed [ProdW-1:0] qq7_q;
  cplx_t                   w7_q;

  always_ff @(posedge clk) begin
    qi7_q <= w6_q.q * state_q[6].wprev.i;
    iq7_q <= w6_q.i * state_q[6].wprev.q;
    ii7_q <= w6_q.i * state_q[6].wprev.i;
    qq7_q <= w6_q.q * state_q[6].wprev.q;
    w7_q  <= w6_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: next state and outputs
  // ---------------------------------------------------------------------------
  fd_state_t                  next;
  fd_state_t                  held;

  // Stage registers of the averages travel beside the state pipe.
  logic signed [ FdFreqW-1:0] freq_q [5:7];
  logic signed [  FdCohW-1:0] coh_q  [5:7];
  logic        [FdCountW-1:0] count_q[5:7];
  logic        [FdPowerW-1:0] power_q[5:7];
  logic        [ FdGainW-1:0] gain_q [6:7];
  logic        [FdShiftW-1:0] shift_q[6:7];

  always_ff @(posedge clk) begin
    freq_q[5]  <= freq4_q;
    coh_q[5]   <= coh4_q;
    count_q[5] <= count4_q;
    power_q[5] <= power4_q;
    gain_q[6]  <= gain5_q;
    shift_q[6] <= shift5_q;
    for (int stage = 6; stage <= 7; stage++) begin
      freq_q[stage]  <= freq_q[stage-1];
      coh_q[stage]   <= coh_q[stage-1];
      count_q[stage] <= count_q[stage-1];
      power_q[stage] <= power_q[stage-1];
    end
    gain_q[7]  <= gain_q[6];
    shift_q[7] <= shift_q[6];
  end

  always_comb begin
    next       = state_q[7];
    next.wprev = w7_q;
    next.pfreq = rsat16(WideW'(qi7_q) - WideW'(iq7_q), 12);
    next.pcoh  = rsat16(WideW'(ii7_q) + WideW'(qq7_q), 12);
    next.power = power_q[7];
    next.gain  = gain_q[7];
    next.shift = shift_q[7];
    next.freq  = freq_q[7];
    next.coh   = coh_q[7];
    next.count = count_q[7];
    held       = state_q[7];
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
