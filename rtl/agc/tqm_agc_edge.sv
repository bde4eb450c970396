// =============================================================================
// tqm_agc_edge.sv : band-edge correlation average
// =============================================================================

module tqm_agc_edge
  import tqm_pkg::*;
  import tqm_agc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic           [TMet:1] live,
           tqm_pair_if.dst          interp,
    input  band_t                   band_rd,
    input  logic                    freeze,
    output band_t                   band_wr,
    output corr_t                   corr_met
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  localparam int unsigned ReadHold = 3;  // cycles 14 to 25
  localparam int unsigned PairHold = 4;  // cycles 20 to 35
  localparam int unsigned NextHold = 6;  // cycles 25 to 48
  localparam int unsigned PairStage = (TAgcWr - TInterp - 1) / 4;
  localparam int unsigned WrStage = (TAgcWr - TGate - 1) / 4;
  localparam int unsigned MetStage = (TMet - TGate - 1) / 4;

  localparam int unsigned ProdW = 2 * DataW + 2;
  localparam int unsigned Digits = DataW / 2;
  localparam int unsigned RoundW = ProdW - CorrRound;
  localparam int unsigned DiffW = CorrW + 1;
  localparam logic [ProdW-1:0] CorrHalf = ProdW'(1) << (CorrRound - 1);

  // Digit sets of the stored pair
  localparam int unsigned Sets = 6;
  localparam int unsigned OnI = 0;
  localparam int unsigned OnQ = 1;
  localparam int unsigned OnQNeg = 2;
  localparam int unsigned MidINeg = 3;
  localparam int unsigned MidQ = 4;
  localparam int unsigned MidQNeg = 5;

  typedef logic [ProdW-1:0] word_t;
  typedef logic [Sets-1:0][Digits-1:0][2:0] digit_sets_t;

  // A correlation component in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  function automatic logic signed [CorrW-1:0] corr_sat(input logic [RoundW-1:0] value);
    logic [RoundW-CorrW:0] top;
    top = value[RoundW-1:CorrW-1];
    if (top == '0 || top == '1) return value[CorrW-1:0];
    return value[RoundW-1] ? {1'b1, {(CorrW - 1) {1'b0}}} : {1'b0, {(CorrW - 1) {1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Context values
  // ---------------------------------------------------------------------------
  corr_t avg_q  [ReadHold];
  pair_t prev_q;

  tqm_hold #(
      .data_t(corr_t),
      .Depth (ReadHold)
  ) u_hold_read (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live[TAgcCtx]),
      .d    (band_rd.corr),
      .stage(avg_q)
  );

  always_ff @(posedge clk) begin
    if (live[TAgcCtx]) prev_q <= '{on: band_rd.prev_on, mid: band_rd.prev_mid};
  end

  // ---------------------------------------------------------------------------
  // Digits of the stored pair
  // ---------------------------------------------------------------------------
  logic        [Sets-1:0][DataW-1:0] set_value;
  logic        [Sets-1:0]            set_negate;
  digit_sets_t                       digits;
  digit_sets_t                       digits_q;

  assign set_value[OnI]      = prev_q.on.i;
  assign set_value[OnQ]      = prev_q.on.q;
  assign set_value[OnQNeg]   = prev_q.on.q;
  assign set_value[MidINeg]  = prev_q.mid.i;
  assign set_value[MidQ]     = prev_q.mid.q;
  assign set_value[MidQNeg]  = prev_q.mid.q;

  assign set_negate[OnI]     = 1'b0;
  assign set_negate[OnQ]     = 1'b0;
  assign set_negate[OnQNeg]  = 1'b1;
  assign set_negate[MidINeg] = 1'b1;
  assign set_negate[MidQ]    = 1'b0;
  assign set_negate[MidQNeg] = 1'b1;

  for (genvar k = 0; k < Sets; k++) begin : g_digits
    tqm_booth #(
        .Width(DataW)
    ) u_digits (
        .value (set_value[k]),
        .negate(set_negate[k]),
        .digits(digits[k])
    );
  end

  always_ff @(posedge clk) begin
    if (live[TInterp-2]) digits_q <= digits;
  end

  // ---------------------------------------------------------------------------
  // Pair of this symbol, stored for the next one
  // ---------------------------------------------------------------------------
  pair_t pair_q[PairHold];

  tqm_hold #(
      .data_t(pair_t),
      .Depth (PairHold)
  ) u_hold_pair (
      .clk  (clk),
      .rst_n(rst_n),
      .start(interp.valid),
      .d    (interp.pair),
      .stage(pair_q)
  );

  // ---------------------------------------------------------------------------
  // Correlation c = o conj(o') - m conj(m')
  // ---------------------------------------------------------------------------
  csa_t cs_i;
  csa_t cs_q;
  csa_t cs_i_q;
  csa_t cs_q_q;

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (ProdW),
      .Products(4)
  ) u_corr_i (
      .x     ({pair_q[0].mid.q, pair_q[0].mid.i, pair_q[0].on.q, pair_q[0].on.i}),
      .digits({digits_q[MidQNeg], digits_q[MidINeg], digits_q[OnQ], digits_q[OnI]}),
      .addend(CorrHalf),
      .sum   (cs_i.sum),
      .carry (cs_i.carry)
  );

  tqm_dot_cs #(
      .XW      (DataW),
      .Digits  (Digits),
      .Width   (ProdW),
      .Products(4)
  ) u_corr_q (
      .x     ({pair_q[0].mid.i, pair_q[0].mid.q, pair_q[0].on.i, pair_q[0].on.q}),
      .digits({digits_q[MidQ], digits_q[MidINeg], digits_q[OnQNeg], digits_q[OnI]}),
      .addend(CorrHalf),
      .sum   (cs_q.sum),
      .carry (cs_q.carry)
  );

  always_ff @(posedge clk) begin
    if (live[TInterp+1]) begin
      cs_i_q <= cs_i;
      cs_q_q <= cs_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and average
  // ---------------------------------------------------------------------------
  corr_t                   round_q;
  logic signed [DiffW-1:0] diff_i_q;
  logic signed [DiffW-1:0] diff_q_q;
  corr_t                   upd_q;
  // The shift of the rounding drops the low bits of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                   sum_i;
  word_t                   sum_q;
  /* verilator lint_on UNUSEDSIGNAL */

  tqm_add_split #(
      .Width(ProdW)
  ) u_sum_i (
      .a       (cs_i_q.sum),
      .b       (cs_i_q.carry),
      .carry_in(1'b0),
      .sum     (sum_i)
  );

  tqm_add_split #(
      .Width(ProdW)
  ) u_sum_q (
      .a       (cs_q_q.sum),
      .b       (cs_q_q.carry),
      .carry_in(1'b0),
      .sum     (sum_q)
  );

  always_ff @(posedge clk) begin
    if (live[TInterp+2]) begin
      round_q <= '{q: corr_sat(sum_q[ProdW-1:CorrRound]), i: corr_sat(sum_i[ProdW-1:CorrRound])};
    end
    if (live[TInterp+3]) begin
      diff_i_q <= DiffW'(round_q.i) - DiffW'(avg_q[2].i);
      diff_q_q <= DiffW'(round_q.q) - DiffW'(avg_q[2].q);
    end
    if (live[TGate-1]) begin
      upd_q <= '{
          q: CorrW'(DiffW'(avg_q[2].q) + (diff_q_q >>> CorrShift)),
          i: CorrW'(DiffW'(avg_q[2].i) + (diff_i_q >>> CorrShift))
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Values for the write and the metrics
  // ---------------------------------------------------------------------------
  corr_t next_q[NextHold];

  tqm_hold #(
      .data_t(corr_t),
      .Depth (NextHold)
  ) u_hold_next (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live[TGate]),
      .d    (freeze ? avg_q[2] : upd_q),
      .stage(next_q)
  );

  assign band_wr = '{
          prev_on: pair_q[PairStage].on,
          prev_mid: pair_q[PairStage].mid,
          corr: next_q[WrStage]
      };
  assign corr_met = next_q[MetStage];

endmodule
