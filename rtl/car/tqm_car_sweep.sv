// =============================================================================
// tqm_car_sweep.sv : coarse frequency sweep control
// =============================================================================

module tqm_car_sweep
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [      ChW-1:0] ch,
    input  sup_state_e                  sup_state,
    input  logic                        fd_lock,
    input  logic                        hold,
    input  cfg_sweep_t                  sweep,
    input  logic        [         15:0] rate_ratio,
    input  logic        [    NumCh-1:0] restart,
    output logic                        out_valid,
    output logic signed [PhaseAccW-1:0] sweep_off,
    output logic                        expired
);

  localparam int unsigned CandW = SweepOffW + 1;
  localparam int unsigned OffProdW = SweepOffW + 17;

  // ---------------------------------------------------------------------------
  // Channel entries
  // ---------------------------------------------------------------------------
  sweep_entry_t                 entry_q    [     NumCh];
  sweep_entry_t                 entry_wr;
  logic                         entry_we;

  // ---------------------------------------------------------------------------
  // Stage 1: flags and dwell count
  // ---------------------------------------------------------------------------
  logic         [     LSweep:1] valid_q;
  logic         [      ChW-1:0] ch_q       [1:TSweepWr];
  cfg_sweep_t                   sweep_q    [1:TSweepWr];
  logic         [         15:0] rate_q     [1:LSweep-1];
  sweep_entry_t                 entry1_q;
  logic                         acquire1_q;
  logic                         cold1_q;
  sweep_entry_t                 read;
  logic         [SweepCountW:0] count_sum;

  assign read = entry_q[ch];
  assign count_sum = (SweepCountW + 1)'(read.count) + (SweepCountW + 1)'(fd_lock ? 1 : 2);

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LSweep-1:1], in_valid};
  end

  always_ff @(posedge clk) begin
    ch_q[1]    <= ch;
    sweep_q[1] <= sweep;
    rate_q[1]  <= rate_ratio;
    for (int stage = 2; stage <= TSweepWr; stage++) begin
      ch_q[stage]    <= ch_q[stage-1];
      sweep_q[stage] <= sweep_q[stage-1];
    end
    for (int stage = 2; stage < LSweep; stage++) rate_q[stage] <= rate_q[stage-1];
  end

  always_ff @(posedge clk) begin
    entry1_q   <= read;
    acquire1_q <= sup_state == SUP_ACQUIRE;
    cold1_q    <= sup_state == SUP_COLD;
    if (sup_state == SUP_LOCKED) entry1_q.good <= 1'b1;
    if (sup_state == SUP_ACQUIRE && !hold) begin
      entry1_q.seen  <= read.seen | fd_lock;
      entry1_q.count <= count_sum[SweepCountW] ? '1 : count_sum[SweepCountW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: advance decision and candidate offset
  // ---------------------------------------------------------------------------
  sweep_entry_t                   entry2_q;
  logic                           advance2_q;
  logic         [       LSweep:2] expired_q;
  logic signed  [      CandW-1:0] cand2_q;
  logic         [SweepCountW-1:0] dwell_limit;

  assign dwell_limit = SweepCountW'({sweep_q[1].dwell, 5'b00000});

  always_ff @(posedge clk) begin
    entry2_q <= entry1_q;
    advance2_q <= cold1_q || entry1_q.pass;
    expired_q[2] <= acquire1_q && sweep_q[1].dwell != '0 && entry1_q.count >= dwell_limit;
    if (entry1_q.pos[0]) cand2_q <= -CandW'(entry1_q.offset);
    else cand2_q <= $signed({1'b0, sweep_q[1].step}) - CandW'(entry1_q.offset);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: range test, skip bits and entry write
  // ---------------------------------------------------------------------------
  logic                        wrap;
  logic        [SweepPosW-1:0] next_pos;
  logic signed [    CandW-1:0] cand_mag;

  assign cand_mag = cand2_q < 0 ? -cand2_q : cand2_q;
  assign wrap = entry2_q.pos == SweepPosW'(SweepPos - 1) || cand_mag > $signed(
      CandW'(sweep_q[2].range)
  );
  assign next_pos = wrap ? '0 : entry2_q.pos + 1'b1;

  always_comb begin
    entry_wr = entry2_q;
    if (advance2_q) begin
      if (entry2_q.seen && !entry2_q.good) entry_wr.skip[entry2_q.pos] = 1'b1;
      entry_wr.pass           = entry_wr.skip[next_pos];
      entry_wr.skip[next_pos] = 1'b0;
      entry_wr.pos            = next_pos;
      entry_wr.offset         = wrap ? '0 : SweepOffW'(cand2_q);
      entry_wr.count          = '0;
      entry_wr.seen           = 1'b0;
      entry_wr.good           = 1'b0;
    end
  end

  assign entry_we = valid_q[TSweepWr-1];

  // Restart runs only while the channel is out of flight, so it never meets the
  // write of the same channel. It wins all the same.
  always_ff @(posedge clk) begin
    for (int index = 0; index < NumCh; index++) begin
      if (!rst_n || restart[index]) entry_q[index] <= '0;
      else if (entry_we && ch_q[TSweepWr-1] == ChW'(index)) entry_q[index] <= entry_wr;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: offset in cycles per sample
  // ---------------------------------------------------------------------------
  localparam int unsigned RateMulW = 17;
  localparam int unsigned RateDigits = (RateMulW + 1) / 2;

  typedef logic [OffProdW-1:0] word_t;

  // A product or sum in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  logic signed [ SweepOffW-1:0]      offset3_q;
  pair_t                             prod4_q;
  logic        [RateDigits-1:0][2:0] rate_digits;
  pair_t                             prod;
  pair_t                             round_pair;
  word_t                             prod_sum;
  logic signed [  OffProdW-1:0]      rounded;

  always_ff @(posedge clk) offset3_q <= entry_wr.offset;

  always_ff @(posedge clk) expired_q[LSweep:3] <= expired_q[LSweep-1:2];

  // Product in carry-save form, rounded in stage 5
  tqm_booth #(
      .Width(RateMulW)
  ) u_rate_digits (
      .value ({1'b0, rate_q[3]}),
      .negate(1'b0),
      .digits(rate_digits)
  );

  tqm_mul_cs #(
      .XW    (SweepOffW),
      .Digits(RateDigits),
      .Width (OffProdW)
  ) u_prod (
      .x     (offset3_q),
      .digits(rate_digits),
      .sum   (prod.sum),
      .carry (prod.carry)
  );

  always_ff @(posedge clk) prod4_q <= prod;

  tqm_csa #(
      .Width(OffProdW),
      .Terms(3)
  ) u_round_csa (
      .terms({prod4_q, word_t'(128)}),
      .sum  (round_pair.sum),
      .carry(round_pair.carry)
  );

  tqm_add_split #(
      .Width(OffProdW)
  ) u_round_add (
      .a       (round_pair.sum),
      .b       (round_pair.carry),
      .carry_in(1'b0),
      .sum     (prod_sum)
  );

  assign rounded = $signed(prod_sum) >>> 8;

  always_ff @(posedge clk) begin
    if (rounded > OffProdW'(8388607)) sweep_off <= 24'sh7fffff;
    else if (rounded < -OffProdW'(8388608)) sweep_off <= 24'sh800000;
    else sweep_off <= PhaseAccW'(rounded);
  end

  assign out_valid = valid_q[LSweep];
  assign expired   = expired_q[LSweep];

endmodule
