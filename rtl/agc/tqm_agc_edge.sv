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

  localparam int unsigned ProdW = 2 * DataW + 1;
  localparam int unsigned Digits = DataW / 2;
  localparam int unsigned DiffW = CorrW + 1;

  // Components of c, and its four terms in the order m o' then o m
  localparam int unsigned CompI = 0;
  localparam int unsigned CompQ = 1;
  localparam int unsigned Terms = 4;
  localparam int unsigned StoredTerms = 2;

  typedef logic [ProdW-1:0] word_t;
  typedef logic [Terms-1:0][DataW-1:0] term_x_t;
  typedef logic [Terms-1:0][Digits-1:0][2:0] term_digits_t;

  // A product or a sum of products in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  function automatic logic signed [CorrW-1:0] corr_sat(input logic [ProdW-1:0] value);
    if (value[ProdW-1] == value[CorrW-1]) return value[CorrW-1:0];
    return value[ProdW-1] ? {1'b1, {(CorrW - 1) {1'b0}}} : {1'b0, {(CorrW - 1) {1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Context values
  // ---------------------------------------------------------------------------
  corr_t avg_q  [ReadHold];
  cplx_t prev_q;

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
    if (live[TAgcCtx]) prev_q <= band_rd.prev_on;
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
  // Correlation c = m conj(o') - o conj(m)
  // ---------------------------------------------------------------------------
  // c.i = m.i o'.i + m.q o'.q - o.i m.i - o.q m.q
  // c.q = m.q o'.i - m.i o'.q - o.q m.i + o.i m.q
  term_x_t             term_value;
  term_x_t             term_x     [2];
  logic    [Terms-1:0] term_negate[2];
  logic    [CorrW-1:0] corr_r     [2];

  // The digits of o' are recoded from the context, those of m as the pair
  // arrives
  assign term_value         = {interp.pair.mid.q, interp.pair.mid.i, prev_q.q, prev_q.i};
  assign term_x[CompI]      = {pair_q[0].on.q, pair_q[0].on.i, pair_q[0].mid.q, pair_q[0].mid.i};
  assign term_x[CompQ]      = {pair_q[0].on.i, pair_q[0].on.q, pair_q[0].mid.i, pair_q[0].mid.q};
  assign term_negate[CompI] = 4'b1100;
  assign term_negate[CompQ] = 4'b0110;

  // Each product of a component is registered in carry-save form, and the
  // four are summed in the next stage, because the trees of two and of four
  // products missed the clock.
  for (genvar comp = 0; comp < 2; comp++) begin : g_comp
    term_digits_t             digits;
    term_digits_t             digits_q;
    csa_t                     prod      [Terms];
    csa_t                     prod_q    [Terms];
    csa_t                     corr_cs;
    csa_t                     corr_cs_q;
    word_t                    corr_full;
    logic         [CorrW-1:0] corr_r_q;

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
        .Terms(2 * Terms)
    ) u_corr_csa (
        .terms({prod_q[0], prod_q[1], prod_q[2], prod_q[3]}),
        .sum  (corr_cs.sum),
        .carry(corr_cs.carry)
    );

    tqm_add_split #(
        .Width(ProdW)
    ) u_sum (
        .a       (corr_cs_q.sum),
        .b       (corr_cs_q.carry),
        .carry_in(1'b0),
        .sum     (corr_full)
    );

    always_ff @(posedge clk) begin
      if (live[TInterp-2]) digits_q[StoredTerms-1:0] <= digits[StoredTerms-1:0];
      if (interp.valid) digits_q[Terms-1:StoredTerms] <= digits[Terms-1:StoredTerms];
      if (live[TInterp+1]) prod_q <= prod;
      if (live[TInterp+2]) corr_cs_q <= corr_cs;
    end

    always_ff @(posedge clk) begin
      if (live[TInterp+3]) corr_r_q <= corr_sat(corr_full);
    end

    assign corr_r[comp] = corr_r_q;
  end

  // ---------------------------------------------------------------------------
  // Average, Q' = Q + rnd(r - Q, 8)
  // ---------------------------------------------------------------------------
  logic  [DiffW-1:0] diff     [2];
  // The step drops the low bits of the difference
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [DiffW-1:0] diff_q   [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [CorrW-1:0] step     [2];
  logic              step_half[2];
  logic  [CorrW-1:0] upd_value[2];
  corr_t             upd;

  tqm_add_split #(
      .Width(DiffW)
  ) u_diff_i (
      .a       (DiffW'($signed(corr_r[CompI]))),
      .b       (~DiffW'(avg_q[2].i)),
      .carry_in(1'b1),
      .sum     (diff[CompI])
  );

  tqm_add_split #(
      .Width(DiffW)
  ) u_diff_q (
      .a       (DiffW'($signed(corr_r[CompQ]))),
      .b       (~DiffW'(avg_q[2].q)),
      .carry_in(1'b1),
      .sum     (diff[CompQ])
  );

  always_ff @(posedge clk) begin
    if (live[TGate-1]) diff_q <= diff;
  end

  // The rounding half enters as the carry of the update. A frozen slot adds
  // nothing to Q.
  for (genvar comp = 0; comp < 2; comp++) begin : g_step
    always_comb begin
      step[comp]      = CorrW'($signed(diff_q[comp][DiffW-1:CorrShift]));
      step_half[comp] = diff_q[comp][CorrShift-1];
      if (freeze) begin
        step[comp]      = '0;
        step_half[comp] = 1'b0;
      end
    end
  end

  tqm_add_split #(
      .Width(CorrW)
  ) u_upd_i (
      .a       (avg_q[2].i),
      .b       (step[CompI]),
      .carry_in(step_half[CompI]),
      .sum     (upd_value[CompI])
  );

  tqm_add_split #(
      .Width(CorrW)
  ) u_upd_q (
      .a       (avg_q[2].q),
      .b       (step[CompQ]),
      .carry_in(step_half[CompQ]),
      .sum     (upd_value[CompQ])
  );

  assign upd = '{q: upd_value[CompQ], i: upd_value[CompI]};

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

  assign band_wr  = '{prev_on: pair_q[PairStage].on, corr: next_q[WrStage]};
  assign corr_met = next_q[MetStage];

endmodule
