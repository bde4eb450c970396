// =============================================================================
// tqm_slc_cross.sv : corner move of the cross constellations
// =============================================================================

module tqm_slc_cross
  import tqm_pkg::*;
(
    input  qam_e  qam,
    input  cplx_t y,
    input  dec_t  square,
    output dec_t  dec
);

  localparam logic signed [DecW-1:0] Inner32 = 5'sd3;
  localparam logic signed [DecW-1:0] Inner128 = 5'sd7;

  logic                   neg_i;
  logic                   neg_q;
  logic                   corner32;
  logic                   corner128;
  logic signed [ DataW:0] diff;
  logic signed [ DataW:0] sum;
  logic        [ DataW:0] diff_word;
  logic        [ DataW:0] sum_word;
  logic                   i_larger;
  logic                   equal;
  logic                   move_q;
  logic signed [DecW-1:0] inner;

  // ---------------------------------------------------------------------------
  // Removed corners
  // ---------------------------------------------------------------------------
  function automatic logic [DecW-1:0] magnitude(input logic signed [DecW-1:0] a);
    return a[DecW-1] ? unsigned'(-a) : unsigned'(a);
  endfunction

  assign corner32 = (qam == QAM32) && (magnitude(
      square.i
  ) == 5'd5) && (magnitude(
      square.q
  ) == 5'd5);
  assign corner128 = (qam == QAM128) && (magnitude(
      square.i
  ) >= 5'd9) && (magnitude(
      square.q
  ) >= 5'd9);

  // ---------------------------------------------------------------------------
  // Compare |y.i| with |y.q|
  // ---------------------------------------------------------------------------
  // The sign of |y.i| - |y.q| is read from y.i - y.q or y.i + y.q by the two
  // signs, which avoids forming the magnitudes.
  assign neg_i = y.i[DataW-1];
  assign neg_q = y.q[DataW-1];

  // Split adders keep the carry chains off the decision path
  tqm_add_split #(
      .Width(DataW + 1)
  ) u_diff_add (
      .a       ({y.i[DataW-1], y.i}),
      .b       (~{y.q[DataW-1], y.q}),
      .carry_in(1'b1),
      .sum     (diff_word)
  );

  tqm_add_split #(
      .Width(DataW + 1)
  ) u_sum_add (
      .a       ({y.i[DataW-1], y.i}),
      .b       ({y.q[DataW-1], y.q}),
      .carry_in(1'b0),
      .sum     (sum_word)
  );

  assign diff = signed'(diff_word);
  assign sum  = signed'(sum_word);

  always_comb begin
    case ({
      neg_i, neg_q
    })
      2'b00:   i_larger = diff > 0;
      2'b01:   i_larger = sum > 0;
      2'b10:   i_larger = sum < 0;
      default: i_larger = diff < 0;
    endcase
    equal = (neg_i == neg_q) ? (diff == 0) : (sum == 0);
  end

  // ties move Q when y.i is not negative, the larger I of the two points
  assign move_q = i_larger || (equal && !neg_i);

  // ---------------------------------------------------------------------------
  // Move to the nearest allowed point
  // ---------------------------------------------------------------------------
  assign inner  = corner32 ? Inner32 : Inner128;

  always_comb begin
    dec = square;
    if (corner32 || corner128) begin
      if (move_q) begin
        dec.q = square.q[DecW-1] ? -inner : inner;
      end else begin
        dec.i = square.i[DecW-1] ? -inner : inner;
      end
    end
  end

endmodule
