// =============================================================================
// tqm_ctx_in.sv : input stage, sample buffer and windows
// =============================================================================

module tqm_ctx_in
  import tqm_pkg::*;
  import tqm_ctx_pkg::*;
#(
    parameter int unsigned Channels = NumCh
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [  PhaseW-1:0] phase,
    input  rec_t [RecDepth-1:0] hist,
    // input stream
    input  logic                s_valid,
    output logic                s_ready,
    input  smp_t                s_data,
    input  logic [     ChW-1:0] s_id,
    // channel control
    input  logic [   NumCh-1:0] enable,
    input  cfg_t [   NumCh-1:0] cfg_shadow,
    input  cfg_t [   NumCh-1:0] cfg,
    input  logic [Channels-1:0] init_next,
    input  logic [Channels-1:0] restart_due,
    output logic [Channels-1:0] sample_ok,
    // events
    output logic                ev_disabled,
    output logic                ev_overflow,
    output logic [     ChW-1:0] ev_overflow_ch,
    // windows
    input  logic                win_req_valid,
    input  logic [ WinOffW-1:0] win_req_off,
    output logic                win_rsp_valid,
    output logic [ WinOffW-1:0] win_rsp_off,
    output smp_t [         3:0] win_rsp_smp,
    // need report
    input  logic                need_valid,
    input  logic [   NeedW-1:0] need_consumed,
    input  logic [   NeedW-1:0] need_need
);

  localparam int unsigned BankRows = Channels * BufDepth / BufBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned RowLoW = $clog2(BufDepth / BufBanks);
  localparam int unsigned SelW = RowW - RowLoW;
  localparam int unsigned BankW = $clog2(BufBanks);
  localparam int unsigned MidIdx = rec_index(TWinMid);
  localparam int unsigned OnIdx = rec_index(TWinOn);
  localparam int unsigned NeedIdx = rec_index(TNeed);

  logic s_ready_q;
  logic [BufPtrW-1:0] wr_ptr_q[Channels];
  logic [BufPtrW-1:0] base_q[Channels];
  logic signed [BalW-1:0] balance_q[Channels];
  logic [NeedW-1:0] need_q[Channels];

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic beat;
  logic known;
  logic enabled;
  logic full;
  logic accept;
  logic [Channels-1:0] arrive;
  logic [SelW-1:0] in_sel;
  logic [BufPtrW-1:0] in_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) s_ready_q <= 1'b0;
    else s_ready_q <= 1'b1;
  end

  assign s_ready = s_ready_q && rst_n;

  assign beat = s_valid && s_ready;
  assign known = 32'(s_id) < Channels;
  assign enabled = known && enable[s_id];
  assign in_sel = s_id[SelW-1:0];
  assign in_ptr = wr_ptr_q[in_sel];
  assign full = (balance_q[in_sel] >= BalW'(FullLevel)) && !restart_due[in_sel];
  assign accept = beat && enabled && !full;

  // Each counter takes the beat of its own channel from its own full flag,
  // so the channel number reaches it through one compare and not the flag
  // mux. The counters have a reset of their own, so the beat is taken ahead
  // of the reset gate of the ready output.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      arrive[c] = s_valid && s_ready_q && s_id == ChW'(c) && enable[c] &&
          !(balance_q[c] >= BalW'(FullLevel) && !restart_due[c]);
    end
  end

  logic ev_disabled_q;
  logic ev_overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_disabled_q  <= 1'b0;
      ev_overflow_q  <= 1'b0;
      ev_overflow_ch <= '0;
    end else begin
      ev_disabled_q <= beat && !enabled;
      ev_overflow_q <= beat && enabled && full;
      if (beat && enabled && full) ev_overflow_ch <= s_id;
    end
  end

  assign ev_disabled = ev_disabled_q && rst_n;
  assign ev_overflow = ev_overflow_q && rst_n;

  // ---------------------------------------------------------------------------
  // Window address
  // ---------------------------------------------------------------------------
  logic win_mid;
  logic win_on;
  logic win_hit;
  logic [ChW-1:0] win_ch;
  logic [SelW-1:0] win_sel;
  logic [BufPtrW-1:0] win_start;
  logic [BankW-1:0] start_bank_q;
  logic win_rsp_valid_q;
  logic [BufPtrW-1:0] bank_idx[BufBanks];
  logic [RowW-1:0] rd_row[BufBanks];
  smp_t bank_data[BufBanks];

  assign win_mid = (phase == slot_phase(TWinMid)) && hist[MidIdx].valid;
  assign win_on = (phase == slot_phase(TWinOn)) && hist[OnIdx].valid;
  assign win_hit = win_req_valid && (win_mid || win_on);
  assign win_ch = win_mid ? hist[MidIdx].ch : hist[OnIdx].ch;
  assign win_sel = win_ch[SelW-1:0];
  assign win_start = base_q[win_sel] + win_req_off;

  // Bank b holds the window sample whose index is b modulo 4
  always_comb begin
    for (int unsigned b = 0; b < BufBanks; b++) begin
      logic [BankW-1:0] lane;
      lane = BankW'(b) - win_start[BankW-1:0];
      bank_idx[b] = win_start + BufPtrW'(lane);
      rd_row[b] = {win_sel, bank_idx[b][BufPtrW-1:BankW]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_rsp_valid_q <= 1'b0;
      win_rsp_off <= '0;
      start_bank_q <= '0;
    end else begin
      win_rsp_valid_q <= win_hit;
      if (win_hit) begin
        win_rsp_off  <= win_req_off;
        start_bank_q <= win_start[BankW-1:0];
      end
    end
  end

  assign win_rsp_valid = win_rsp_valid_q && rst_n;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      win_rsp_smp[k] = bank_data[start_bank_q+BankW'(k)];
    end
  end

  // ---------------------------------------------------------------------------
  // Sample banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BufBanks; b++) begin : g_bank
    tqm_ram_1r1w #(
        .Depth(BankRows),
        .Width($bits(smp_t))
    ) u_bank (
        .clk    (clk),
        .rd_en  (win_hit),
        .rd_addr(rd_row[b]),
        .rd_data(bank_data[b]),
        .wr_en  (accept && in_ptr[BankW-1:0] == BankW'(b)),
        .wr_addr({in_sel, in_ptr[BufPtrW-1:BankW]}),
        .wr_data(s_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Need report
  // ---------------------------------------------------------------------------
  logic need_hit;
  logic [ChW-1:0] need_ch;

  assign need_hit = need_valid && (phase == slot_phase(TNeed)) && hist[NeedIdx].valid;
  assign need_ch  = hist[NeedIdx].ch;

  // ---------------------------------------------------------------------------
  // Channel pointers and balance
  // ---------------------------------------------------------------------------
  // Samples of two half symbols, rounded down, plus the window length
  function automatic logic [NeedW-1:0] restart_need(input logic [TimNcoW-24:0] half_symbols);
    logic [TimNcoW-22:0] sum;
    sum = {1'b0, half_symbols} + 3;
    return (sum > (TimNcoW - 21)'({NeedW{1'b1}})) ? {NeedW{1'b1}} : NeedW'(sum);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        wr_ptr_q[c] <= '0;
        base_q[c] <= '0;
        balance_q[c] <= '0;
        need_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        logic added;
        logic used;
        added = arrive[c];
        used  = need_hit && need_ch == ChW'(c);

        if (added) wr_ptr_q[c] <= wr_ptr_q[c] + 1'b1;

        if (restart_due[c]) begin
          balance_q[c] <= $signed(BalW'(added));
          base_q[c] <= wr_ptr_q[c];
          need_q[c] <= restart_need(cfg_shadow[c].tim_step[TimNcoW-1:23]);
        end else begin
          balance_q[c] <= balance_q[c] + $signed(
              BalW'(added)
          ) - (used ? $signed(
              BalW'(need_consumed)
          ) : BalW'(0));
          if (used) begin
            base_q[c] <= base_q[c] + need_consumed;
            need_q[c] <= need_need;
          end
        end
      end
    end
  end

  // A context-init slot starts from position 0 with the configured step, so
  // the need reported by the slot before it does not cover it.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      logic [NeedW-1:0] init_need;
      logic [NeedW-1:0] need_eff;
      init_need = restart_need(cfg[c].tim_step[TimNcoW-1:23]);
      need_eff = (init_next[c] && init_need > need_q[c]) ? init_need : need_q[c];
      sample_ok[c] = !balance_q[c][BalW-1] && (balance_q[c] >= $signed({2'b00, need_eff}));
    end
  end

endmodule
