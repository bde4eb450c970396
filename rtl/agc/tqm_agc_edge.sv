// =============================================================================
// tqm_agc_edge.sv : band-edge power averages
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
    output band_t                   band_met
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  localparam int unsigned ReadHold = 3;  // cycles 14 to 25
  localparam int unsigned NextHold = 6;  // cycles 25 to 48
  localparam int unsigned WrStage = (TAgcWr - TGate - 1) / 4;
  localparam int unsigned MetStage = (TMet - TGate - 1) / 4;

  localparam int unsigned WordW = 2 * EdgeW;
  localparam int unsigned Digits = (EdgeW + 1) / 2;
  localparam int unsigned BandInW = WordW - BandShift;
  localparam logic [WordW-1:0] BandHalf = WordW'(1) << (BandShift - 1);

  typedef logic [WordW-1:0] word_t;
  typedef logic [Digits-1:0][2:0] digits_t;

  // A square in carry-save form
  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  function automatic logic [BandW-1:0] band_sat(input logic [BandInW-1:0] value);
    return (|value[BandInW-1:BandW]) ? '1 : value[BandW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Context values
  // ---------------------------------------------------------------------------
  band_t band_q[ReadHold];

  tqm_hold #(
      .data_t(band_t),
      .Depth (ReadHold)
  ) u_hold_read (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live[TAgcCtx]),
      .d    (band_rd),
      .stage(band_q)
  );

  // ---------------------------------------------------------------------------
  // Edge squares
  // ---------------------------------------------------------------------------
  logic signed [EdgeW-1:0] edge_in  [4];
  logic signed [EdgeW-1:0] edge_q   [4];
  csa_t                    edge_sq_q[4];
  csa_t                    edge_sq  [4];

  // z_on + j z_mid and z_on - j z_mid
  assign edge_in[0] = EdgeW'(interp.pair.on.i) - EdgeW'(interp.pair.mid.q);
  assign edge_in[1] = EdgeW'(interp.pair.on.q) + EdgeW'(interp.pair.mid.i);
  assign edge_in[2] = EdgeW'(interp.pair.on.i) + EdgeW'(interp.pair.mid.q);
  assign edge_in[3] = EdgeW'(interp.pair.on.q) - EdgeW'(interp.pair.mid.i);

  always_ff @(posedge clk) begin
    if (interp.valid) edge_q <= edge_in;
  end

  // Digits are recoded beside the edge sums, and the squares stay in
  // carry-save form until the band sums
  for (genvar k = 0; k < 4; k++) begin : g_square
    digits_t digits;
    digits_t digits_q;

    tqm_booth #(
        .Width(EdgeW)
    ) u_digits (
        .value (edge_in[k]),
        .negate(1'b0),
        .digits(digits)
    );

    always_ff @(posedge clk) begin
      if (interp.valid) digits_q <= digits;
    end

    tqm_mul_cs #(
        .XW    (EdgeW),
        .Digits(Digits),
        .Width (WordW)
    ) u_square (
        .x     (edge_q[k]),
        .digits(digits_q),
        .sum   (edge_sq[k].sum),
        .carry (edge_sq[k].carry)
    );
  end

  always_ff @(posedge clk) begin
    if (live[TInterp+1]) edge_sq_q <= edge_sq;
  end

  // ---------------------------------------------------------------------------
  // Band averages
  // ---------------------------------------------------------------------------
  band_t                     band_in_q;
  logic signed [    BandW:0] band_diff_q[2];
  band_t                     band_upd_q;
  logic        [BandInW-1:0] band_round [2];

  for (genvar side = 0; side < 2; side++) begin : g_band_sum
    csa_t  band_pair;
    // The shift of the rounding drops the low bits of the sum
    /* verilator lint_off UNUSEDSIGNAL */
    word_t band_power;
    /* verilator lint_on UNUSEDSIGNAL */

    tqm_csa #(
        .Width(WordW),
        .Terms(5)
    ) u_band_csa (
        .terms({edge_sq_q[2*side], edge_sq_q[2*side+1], BandHalf}),
        .sum  (band_pair.sum),
        .carry(band_pair.carry)
    );

    tqm_add_split #(
        .Width(WordW)
    ) u_band_add (
        .a       (band_pair.sum),
        .b       (band_pair.carry),
        .carry_in(1'b0),
        .sum     (band_power)
    );

    assign band_round[side] = band_power[WordW-1:BandShift];
  end

  always_ff @(posedge clk) begin
    if (live[TInterp+2]) begin
      band_in_q <= '{hi: band_sat(band_round[0]), lo: band_sat(band_round[1])};
    end
    if (live[TInterp+3]) begin
      band_diff_q[0] <= signed'({1'b0, band_in_q.hi}) - signed'({1'b0, band_q[2].hi});
      band_diff_q[1] <= signed'({1'b0, band_in_q.lo}) - signed'({1'b0, band_q[2].lo});
    end
    if (live[TGate-1]) begin
      band_upd_q <= '{
          hi: BandW'(signed'({1'b0, band_q[2].hi}) + (band_diff_q[0] >>> BandShift)),
          lo: BandW'(signed'({1'b0, band_q[2].lo}) + (band_diff_q[1] >>> BandShift))
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Values for the write and the metrics
  // ---------------------------------------------------------------------------
  band_t band_next_q[NextHold];

  tqm_hold #(
      .data_t(band_t),
      .Depth (NextHold)
  ) u_hold_next (
      .clk  (clk),
      .rst_n(rst_n),
      .start(live[TGate]),
      .d    (freeze ? band_q[2] : band_upd_q),
      .stage(band_next_q)
  );

  assign band_wr  = band_next_q[WrStage];
  assign band_met = band_next_q[MetStage];

endmodule
