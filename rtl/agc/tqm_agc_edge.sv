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

  // Components of c, and its four terms in the order o o' then m m'
  localparam int unsigned CompI = 0;
  localparam int unsigned CompQ = 1;
  localparam int unsigned Terms = 4;

  typedef logic [ProdW-1:0] word_t;
  typedef logic [Terms-1:0][DataW-1:0] term_x_t;
  typedef logic [Terms-1:0][Digits-1:0][2:0] term_digits_t;

  // A product or a sum of products in carry-save form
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
  // c.i = o.i o'.i + o.q o'.q - m.i m'.i - m.q m'.q
  // c.q = o.q o'.i - o.i o'.q - m.q m'.i + m.i m'.q
  term_x_t             term_value;
  term_x_t             term_x     [2];
  logic    [Terms-1:0] term_negate[2];
  corr_t               round_q;
  // The shift of the rounding drops the low bits of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  word_t               sum_full   [2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign term_value         = {prev_q.mid.q, prev_q.mid.i, prev_q.on.q, prev_q.on.i};
  assign term_x[CompI]      = {pair_q[0].mid.q, pair_q[0].mid.i, pair_q[0].on.q, pair_q[0].on.i};
  assign term_x[CompQ]      = {pair_q[0].mid.i, pair_q[0].mid.q, pair_q[0].on.i, pair_q[0].on.q};
  assign term_negate[CompI] = 4'b1100;
  assign term_negate[CompQ] = 4'b0110;

  // Each product of a component is registered in carry-save form, and the
  // four are summed in the next stage, because the trees of two and of four
  // products missed the clock.
  for (genvar comp = 0; comp < 2; comp++) begin : g_comp
    term_digits_t digits;
    term_digits_t digits_q;
    csa_t         prod      [Terms];
    csa_t         prod_q    [Terms];
    csa_t         corr_cs;
    csa_t         corr_cs_q;

    for (genvar t = 0; t < Terms; t++) begin : g_term
      tqm_booth #(
          .Width(DataW)
      ) u_digits (
          .value (term_value[t]),
          .negate(term_negate[comp][t]),
          .digits(digits[t])
      );

      tqm_mul_cs #(
          .XW    (DataW),
          .Digits(Digits),
          .Width (ProdW)
      ) u_prod (
          .x     (term_x[comp][t]),
          .digits(digits_q[t]),
          .sum   (prod[t].sum),
          .carry (prod[t].carry)
      );
    end

    tqm_csa #(
        .Width(ProdW),
        .Terms(2 * Terms + 1)
    ) u_corr_csa (
        .terms({prod_q[0], prod_q[1], prod_q[2], prod_q[3], CorrHalf}),
        .sum  (corr_cs.sum),
        .carry(corr_cs.carry)
    );

    tqm_add_split #(
        .Width(ProdW)
    ) u_sum (
        .a       (corr_cs_q.sum),
        .b       (corr_cs_q.carry),
        .carry_in(1'b0),
        .sum     (sum_full[comp])
    );

    always_ff @(posedge clk) begin
      if (live[TInterp-2]) digits_q <= digits;
      if (live[TInterp+1]) prod_q <= prod;
      if (live[TInterp+2]) corr_cs_q <= corr_cs;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and average
  // ---------------------------------------------------------------------------
  logic signed [DiffW-1:0] diff_i_q;
  logic signed [DiffW-1:0] diff_q_q;
  logic signed [DiffW-1:0] step_i;
  logic signed [DiffW-1:0] step_q;
  corr_t                   upd;

  always_ff @(posedge clk) begin
    if (live[TInterp+3]) begin
      round_q <= '{
          q: corr_sat(sum_full[CompQ][ProdW-1:CorrRound]),
          i: corr_sat(sum_full[CompI][ProdW-1:CorrRound])
      };
    end
    if (live[TGate-1]) begin
      diff_i_q <= DiffW'(round_q.i) - DiffW'(avg_q[2].i);
      diff_q_q <= DiffW'(round_q.q) - DiffW'(avg_q[2].q);
    end
  end

  // A frozen slot adds nothing to Q
  always_comb begin
    step_i = diff_i_q >>> CorrShift;
    step_q = diff_q_q >>> CorrShift;
    if (freeze) begin
      step_i = '0;
      step_q = '0;
    end
  end

  assign upd = '{q: CorrW'(DiffW'(avg_q[2].q) + step_q), i: CorrW'(DiffW'(avg_q[2].i) + step_i)};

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
      .d    (upd),
      .stage(next_q)
  );

  assign band_wr = '{
          prev_on: pair_q[PairStage].on,
          prev_mid: pair_q[PairStage].mid,
          corr: next_q[WrStage]
      };
  assign corr_met = next_q[MetStage];

endmodule
