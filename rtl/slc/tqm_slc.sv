// =============================================================================
// tqm_slc.sv : slicer, soft output and MER
// =============================================================================

module tqm_slc
  import tqm_pkg::*;
  import tqm_slc_pkg::*;
  import tqm_mer_log_rom_pkg::*;
#(
    parameter bit CrossEn = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          tqm_slot_if.dst slot,
          tqm_seg_if.unit seg,
          tqm_cplx_if.dst y,
          tqm_slc_if.src  res,
          tqm_gate_if.dst gate,
          tqm_met_if.slc  met
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  // A value computed at cycle c is kept in a chain of registers reloaded every
  // 4 cycles, so entry j holds it during cycles c+4j+1 to c+4j+4.
  localparam int unsigned TCtx = TSlcRd + 1;  // 35
  localparam int unsigned DescHold = 11;  // cycles 1 to 44
  localparam int unsigned FreezeHold = 6;  // cycles 25 to 48
  localparam int unsigned WinHold = 3;  // cycles 37 to 48
  localparam int unsigned OutHold = 3;  // cycles 41 to 52
  localparam int unsigned TMer = TCtx + 5;  // 40
  localparam int unsigned LastLive = TSlcWr;

  typedef struct packed {
    logic init;
    qam_e qam;
  } desc_t;

  typedef struct packed {
    logic              close;
    logic [MerW-1:0]   mer;
    logic [SumW-1:0]   sum;
    logic [CountW-1:0] count;
    logic [ShortW-1:0] eshort;
    logic [ShortW-1:0] decayed;
  } win_t;

  typedef struct packed {
    logic            close;
    logic [MerW-1:0] mer;
  } out_t;

  // ---------------------------------------------------------------------------
  // Slot strobes and descriptor fields
  // ---------------------------------------------------------------------------
  logic  [LastLive:1] live_q;
  desc_t              desc_q  [  DescHold];
  logic               freeze_q[FreezeHold];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[LastLive-1:1], slot.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (slot.valid) begin
      desc_q[0] <= '{init: slot.slot.init, qam: slot.slot.cfg.mode.qam};
    end
    for (int unsigned j = 1; j < DescHold; j++) begin
      if (live_q[4*j]) desc_q[j] <= desc_q[j-1];
    end
    if (gate.valid) begin
      freeze_q[0] <= gate.gate.freeze;
    end
    for (int unsigned j = 1; j < FreezeHold; j++) begin
      if (live_q[TGate+4*j]) freeze_q[j] <= freeze_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Context read, reset values on init
  // ---------------------------------------------------------------------------
  slc_ctx_t rd_ctx;
  slc_ctx_t ctx_q;
  logic     close;

  always_comb begin
    rd_ctx = slc_ctx_t'(seg.rd_data);
    if (desc_q[8].init) begin
      rd_ctx = '{sum: '0, count: '0, eshort: '1, mer: '0};
    end
  end

  always_ff @(posedge clk) begin
    if (live_q[TCtx]) ctx_q <= rd_ctx;
  end

  assign close = (ctx_q.count == WindowLen);

  // ---------------------------------------------------------------------------
  // Window start
  // ---------------------------------------------------------------------------
  // E' = E + asr(32 m - E, 5) is E - ceil(E / 32) + m, so the decayed part is
  // formed here and the symbol adds m alone.
  win_t win_q[WinHold];

  always_ff @(posedge clk) begin
    if (live_q[TCtx+1]) begin
      win_q[0] <= '{
          close: close,
          mer: ctx_q.mer,
          sum: close ? '0 : ctx_q.sum,
          count: close ? '0 : ctx_q.count,
          eshort: ctx_q.eshort,
          decayed: ctx_q.eshort - ShortW'(((ShortW + 1)'(ctx_q.eshort) + 28'd31) >> ShortShift)
      };
    end
    for (int unsigned j = 1; j < WinHold; j++) begin
      if (live_q[TCtx+1+4*j]) win_q[j] <= win_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // MER of the closed window
  // ---------------------------------------------------------------------------
  logic [      SumW-1:0] sum_one_q;
  logic [     LeadW-1:0] lead;
  logic [     LeadW-1:0] lead_q;
  logic [MerLogBits-1:0] index_q;
  logic [          22:0] lead_db_q;
  logic [      MerW-1:0] dist_q;
  logic [      MerW-1:0] mer_calc;
  out_t                  out_q     [OutHold];

  always_comb begin
    lead = '0;
    for (int unsigned b = 0; b < SumW; b++) begin
      if (sum_one_q[b]) lead = LeadW'(b);
    end
  end


  always_ff @(posedge clk) begin
    if (live_q[TCtx+1]) begin
      sum_one_q <= (ctx_q.sum == '0) ? 32'd1 : ctx_q.sum;
    end
    if (live_q[TCtx+2]) begin
      lead_q <= lead;
    end
    if (live_q[TMer-2]) begin
      index_q   <= MerLogBits'({sum_one_q, 6'd0} >> lead_q);
      lead_db_q <= lead_q * Log2Db;
    end
    if (live_q[TMer-1]) begin
      dist_q <= MerW'((lead_db_q + 23'd128) >> 8) + MerW'(MerLogRom[index_q]);
    end
  end

  assign mer_calc = (mer_offset(desc_q[9].qam) > dist_q) ? mer_offset(desc_q[9].qam) - dist_q : '0;

  always_ff @(posedge clk) begin
    if (live_q[TMer]) begin
      out_q[0] <= '{close: win_q[0].close, mer: win_q[0].close ? mer_calc : win_q[0].mer};
    end
    for (int unsigned j = 1; j < OutHold; j++) begin
      if (live_q[TMer+4*j]) out_q[j] <= out_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic  [DecW-1:0] limit;
  dec_t             square;
  dec_t             dec;
  dec_t             dec_q;
  cplx_t            y_q;

  function automatic logic signed [DecW-1:0] slice(input logic signed [DataW-11:0] x,
                                                   input logic [DecW-1:0] top);
    logic signed [6:0] a;
    a = signed'({x, 1'b1});
    if (a > signed'({2'b00, top})) return signed'(top);
    if (a < -signed'({2'b00, top})) return -signed'(top);
    return signed'(a[DecW-1:0]);
  endfunction

  assign limit    = level_max(desc_q[10].qam);
  assign square.i = slice(signed'(y.data.i[DataW-1:10]), limit);
  assign square.q = slice(signed'(y.data.q[DataW-1:10]), limit);

  if (CrossEn) begin : g_cross
    tqm_slc_cross u_cross (
        .qam   (desc_q[10].qam),
        .y     (y.data),
        .square(square),
        .dec   (dec)
    );
  end else begin : g_square
    assign dec = square;
  end

  always_ff @(posedge clk) begin
    if (y.valid) begin
      dec_q <= dec;
      y_q   <= y.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Slicer outputs
  // ---------------------------------------------------------------------------
  slc_res_t res_q;
  logic [2:0] shift;

  function automatic logic signed [DataW-1:0] error_value(input logic signed [DataW-1:0] x,
                                                          input logic signed [DecW-1:0] a);
    logic signed [DataW:0] e;
    e = (DataW + 1)'(x) - ((DataW + 1)'(a) <<< GridShift);
    if (e > 17'sd32767) return 16'sh7FFF;
    if (e < -17'sd32768) return 16'sh8000;
    return signed'(e[DataW-1:0]);
  endfunction

  function automatic logic [SoftW-1:0] soft_value(input logic signed [DataW-1:0] x,
                                                  input logic [2:0] s);
    logic signed [DataW:0] r;
    r = ((DataW + 1)'(x) + (17'sd1 <<< (s - 3'd1))) >>> s;
    if (r > 17'sd511) return 10'h1FF;
    if (r < -17'sd512) return 10'h200;
    return r[SoftW-1:0];
  endfunction

  function automatic logic [LevelW-1:0] level_index(input logic signed [DecW-1:0] a,
                                                    input logic [DecW-1:0] top);
    return LevelW'((unsigned'((DecW + 1)'(a)) + {1'b0, top}) >> 1);
  endfunction

  assign shift = soft_shift(desc_q[10].qam);

  always_ff @(posedge clk) begin
    if (live_q[TY+1]) begin
      res_q.err    <= '{q: error_value(y_q.q, dec_q.q), i: error_value(y_q.i, dec_q.i)};
      res_q.dec    <= dec_q;
      res_q.soft_q <= soft_value(y_q.q, shift);
      res_q.soft_i <= soft_value(y_q.i, shift);
      res_q.level_q <= level_index(dec_q.q, level_max(desc_q[10].qam));
      res_q.level_i <= level_index(dec_q.i, level_max(desc_q[10].qam));
    end
  end

  assign res.valid = live_q[TSlc];
  assign res.res   = res_q;

  // ---------------------------------------------------------------------------
  // Error power arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned Digits = (DataW + 1) / 2;

  typedef logic [SumW-1:0] word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Error power and window update
  // ---------------------------------------------------------------------------
  pair_t                    err_sq_i_q;
  pair_t                    err_sq_q_q;
  pair_t                    err_pow_pair;
  logic  [   SumW-1:0]      err_pow_sum;
  logic  [ErrPowW-1:0]      err_pow_q;
  logic  [ErrPowW-1:0]      sum_add_q;
  logic  [   SumW-1:0]      sum_next;
  logic  [   SumW-1:0]      sum_new_q;
  logic  [ CountW-1:0]      count_new_q;
  logic  [ ShortW-1:0]      eshort_new_q;

  // Both squares are below 2^30, so the sum modulo 2^32 is exact
  logic  [ Digits-1:0][2:0] err_i_digits;
  logic  [ Digits-1:0][2:0] err_q_digits;
  pair_t                    err_sq_i;
  pair_t                    err_sq_q;

  // Squares of the error in carry-save form
  tqm_booth #(
      .Width(DataW)
  ) u_err_i_digits (
      .value (res_q.err.i),
      .negate(1'b0),
      .digits(err_i_digits)
  );

  tqm_booth #(
      .Width(DataW)
  ) u_err_q_digits (
      .value (res_q.err.q),
      .negate(1'b0),
      .digits(err_q_digits)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_err_sq_i (
      .x     (res_q.err.i),
      .digits(err_i_digits),
      .sum   (err_sq_i.sum),
      .carry (err_sq_i.carry)
  );

  tqm_mul_cs #(
      .XW    (DataW),
      .Digits(Digits),
      .Width (SumW)
  ) u_err_sq_q (
      .x     (res_q.err.q),
      .digits(err_q_digits),
      .sum   (err_sq_q.sum),
      .carry (err_sq_q.carry)
  );

  tqm_csa #(
      .Width(SumW),
      .Terms(4)
  ) u_err_pow_csa (
      .terms({err_sq_i_q, err_sq_q_q}),
      .sum  (err_pow_pair.sum),
      .carry(err_pow_pair.carry)
  );

  tqm_add_split #(
      .Width(SumW)
  ) u_err_pow_add (
      .a       (err_pow_pair.sum),
      .b       (err_pow_pair.carry),
      .carry_in(1'b0),
      .sum     (err_pow_sum)
  );

  always_ff @(posedge clk) begin
    if (live_q[TSlc]) begin
      err_sq_i_q <= err_sq_i;
      err_sq_q_q <= err_sq_q;
    end
    if (live_q[TSlc+1]) begin
      err_pow_q <= (|err_pow_sum[SumW-1:ErrPowW]) ? ErrPowMax : err_pow_sum[ErrPowW-1:0];
    end
    if (live_q[TMet-1]) begin
      sum_add_q <= freeze_q[5] ? '0 : err_pow_q;
      if (freeze_q[5]) begin
        count_new_q  <= win_q[2].count;
        eshort_new_q <= win_q[2].eshort;
      end else begin
        count_new_q  <= win_q[2].count + 1'b1;
        eshort_new_q <= win_q[2].decayed + ShortW'(err_pow_q);
      end
    end
    if (live_q[TMet]) sum_new_q <= sum_next;
  end

  // The window sum is only written back, so it is added a cycle after the
  // other fields, from a registered addend that keeps the freeze fan-out off
  // its carry chain.
  tqm_add_split #(
      .Width(SumW)
  ) u_sum_add (
      .a       (win_q[2].sum),
      .b       (SumW'(sum_add_q)),
      .carry_in(1'b0),
      .sum     (sum_next)
  );

  // ---------------------------------------------------------------------------
  // Metrics and context write
  // ---------------------------------------------------------------------------
  assign met.valid = live_q[TMet];
  assign met.mer_db = out_q[1].mer;
  assign met.mer_new = live_q[TMet] && out_q[1].close;
  assign met.err_short = eshort_new_q[ShortW-1:ShortOut];

  assign seg.wr_valid = live_q[TSlcWr];
  assign seg.wr_data = SlcCtxW'(slc_ctx_t
'{sum: sum_new_q, count: count_new_q, eshort: eshort_new_q, mer: out_q[2].mer}
      );

endmodule
