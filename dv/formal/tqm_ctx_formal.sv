// =============================================================================
// tqm_ctx_formal.sv : spacing and context isolation properties
// =============================================================================

// Every input is free. One channel, chosen freely and held, is followed: each
// segment read of that channel must return what its own last slot wrote.
module tqm_ctx_formal
  import tqm_pkg::*;
#(
    parameter  int unsigned Channels = 2,
    localparam int unsigned NumSeg   = 9,
    localparam int unsigned SegW     = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic  [    ChW-1:0]           watch,
    // input and output streams
    input logic                          s_valid,
    input logic  [  2*InW-1:0]           s_data,
    input logic  [    ChW-1:0]           s_id,
    input logic                          m_ready,
    // register block
    input cfg_t  [  NumCh-1:0]           cfg,
    input cfg_t  [  NumCh-1:0]           cfg_shadow,
    input logic  [  NumCh-1:0]           enable,
    input logic  [  NumCh-1:0]           restart_req,
    // sequencer
    input mode_t [  NumCh-1:0]           mode_mode,
    input logic  [  NumCh-1:0]           mode_save,
    input logic  [  NumCh-1:0]           mode_restore,
    input logic  [  NumCh-1:0]           mode_first,
    // units
    input logic                          win_req_valid,
    input logic  [WinOffW-1:0]           win_req_off,
    input logic                          need_valid,
    input logic  [  NeedW-1:0]           need_consumed,
    input logic  [  NeedW-1:0]           need_need,
    input logic                          beat_valid,
    input beat_t                         beat_beat,
    input logic  [ NumSeg-1:0]           seg_wr_valid,
    input logic  [ NumSeg-1:0][SegW-1:0] seg_wr_data
);

  localparam int unsigned RecLen = TLastWr + 2;

  localparam int unsigned SegTim = 0;
  localparam int unsigned SegAgc = 1;
  localparam int unsigned SegEq = 2;
  localparam int unsigned SegCoef = 3;
  localparam int unsigned SegCar = 4;
  localparam int unsigned SegSlc = 5;
  localparam int unsigned SegSup = 6;
  localparam int unsigned SegLine = 7;
  localparam int unsigned SegEqLine = 8;

  localparam int unsigned SegRd[NumSeg] = '{
      TTimRd,
      TAgcRd,
      TEqRd,
      TCoefRd,
      TCarRd,
      TSlcRd,
      TSupRd,
      TLineRd,
      TEqLineRd
  };
  localparam int unsigned SegWr[NumSeg] = '{
      TTimWr,
      TAgcWr,
      TEqWr,
      TCoefWr,
      TCarWr,
      TSlcWr,
      TSupWr,
      TLineWr,
      TEqLineWr
  };

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  tqm_csr_if csr ();
  tqm_mode_if mode ();
  tqm_slot_if slot ();
  tqm_win_if win ();
  tqm_need_if need ();
  tqm_beat_if beat ();
  tqm_seg_if #(.Width(SegW)) seg_tim ();
  tqm_seg_if #(.Width(SegW)) seg_agc ();
  tqm_seg_if #(.Width(SegW)) seg_eq ();
  tqm_seg_if #(.Width(SegW)) seg_coef ();
  tqm_seg_if #(.Width(SegW)) seg_car ();
  tqm_seg_if #(.Width(SegW)) seg_slc ();
  tqm_seg_if #(.Width(SegW)) seg_sup ();
  tqm_seg_if #(.Width(SegW)) seg_line ();
  tqm_seg_if #(.Width(SegW)) seg_eq_line ();

  logic s_ready;
  logic m_valid;
  logic [OutDataW-1:0] m_data;

  assign csr.cfg = cfg;
  assign csr.cfg_shadow = cfg_shadow;
  assign csr.enable = enable;
  assign csr.restart_req = restart_req;
  assign csr.mf_coef = '0;
  assign mode.mode = mode_mode;
  assign mode.save = mode_save;
  assign mode.restore = mode_restore;
  assign mode.first = mode_first;
  assign win.req_valid = win_req_valid;
  assign win.req_off = win_req_off;
  assign need.valid = need_valid;
  assign need.consumed = need_consumed;
  assign need.need = need_need;
  assign beat.valid = beat_valid;
  assign beat.beat = beat_beat;

  assign seg_tim.wr_valid = seg_wr_valid[SegTim];
  assign seg_agc.wr_valid = seg_wr_valid[SegAgc];
  assign seg_eq.wr_valid = seg_wr_valid[SegEq];
  assign seg_coef.wr_valid = seg_wr_valid[SegCoef];
  assign seg_car.wr_valid = seg_wr_valid[SegCar];
  assign seg_slc.wr_valid = seg_wr_valid[SegSlc];
  assign seg_sup.wr_valid = seg_wr_valid[SegSup];
  assign seg_line.wr_valid = seg_wr_valid[SegLine];
  assign seg_eq_line.wr_valid = seg_wr_valid[SegEqLine];
  assign seg_tim.wr_data = seg_wr_data[SegTim];
  assign seg_agc.wr_data = seg_wr_data[SegAgc];
  assign seg_eq.wr_data = seg_wr_data[SegEq];
  assign seg_coef.wr_data = seg_wr_data[SegCoef];
  assign seg_car.wr_data = seg_wr_data[SegCar];
  assign seg_slc.wr_data = seg_wr_data[SegSlc];
  assign seg_sup.wr_data = seg_wr_data[SegSup];
  assign seg_line.wr_data = seg_wr_data[SegLine];
  assign seg_eq_line.wr_data = seg_wr_data[SegEqLine];

  logic [NumSeg-1:0] seg_rd_valid;
  logic [NumSeg-1:0][SegW-1:0] seg_rd_data;

  assign seg_rd_valid = {
    seg_eq_line.rd_valid,
    seg_line.rd_valid,
    seg_sup.rd_valid,
    seg_slc.rd_valid,
    seg_car.rd_valid,
    seg_coef.rd_valid,
    seg_eq.rd_valid,
    seg_agc.rd_valid,
    seg_tim.rd_valid
  };
  assign seg_rd_data = {
    seg_eq_line.rd_data,
    seg_line.rd_data,
    seg_sup.rd_data,
    seg_slc.rd_data,
    seg_car.rd_data,
    seg_coef.rd_data,
    seg_eq.rd_data,
    seg_agc.rd_data,
    seg_tim.rd_data
  };

  tqm_ctx #(
      .TimW    (SegW),
      .LineW   (SegW),
      .AgcW    (SegW),
      .EqW     (SegW),
      .EqLineW (SegW),
      .CoefRowW(SegW),
      .CarW    (SegW),
      .SlcW    (SegW),
      .SupW    (SegW),
      .Channels(Channels)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .s_id       (s_id),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .csr        (csr),
      .mode       (mode),
      .slot       (slot),
      .win        (win),
      .need       (need),
      .beat       (beat),
      .seg_tim    (seg_tim),
      .seg_line   (seg_line),
      .seg_agc    (seg_agc),
      .seg_eq     (seg_eq),
      .seg_eq_line(seg_eq_line),
      .seg_coef   (seg_coef),
      .seg_car    (seg_car),
      .seg_slc    (seg_slc),
      .seg_sup    (seg_sup)
  );

  // ---------------------------------------------------------------------------
  // Start in reset, watch one channel throughout
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;
  logic [ChW-1:0] watch_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) watch_q <= watch;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (watch == watch_q);
    assume (32'(watch) < Channels);
  end

  // ---------------------------------------------------------------------------
  // Own issue record, one entry per cycle
  // ---------------------------------------------------------------------------
  logic [RecLen-1:0] any_q;
  logic [RecLen-1:0] mine_q;
  logic [RecLen-1:0] restore_q;
  logic [RecLen-1:0] keep_q;
  logic [RecLen-1:0] init_q;
  logic [RecLen-1:0] save_q;
  logic mine_now;

  assign mine_now = slot.valid && slot.slot.ch == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_q  <= '0;
      mine_q <= '0;
    end else begin
      any_q  <= {any_q[RecLen-2:0], slot.valid};
      mine_q <= {mine_q[RecLen-2:0], mine_now};
    end
    restore_q <= {restore_q[RecLen-2:0], slot.slot.restore};
    keep_q <= {keep_q[RecLen-2:0], slot.slot.save || slot.slot.init};
    init_q <= {init_q[RecLen-2:0], slot.slot.init};
    save_q <= {save_q[RecLen-2:0], slot.slot.save};
  end

  // any_q[d - 1] holds the slot issued d cycles ago
  function automatic logic mine_at(input int unsigned offset);
    return (offset == 0) ? mine_now : mine_q[offset-1];
  endfunction

  function automatic logic any_at(input int unsigned offset);
    return (offset == 0) ? slot.valid : any_q[offset-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Issue phase and spacing
  // ---------------------------------------------------------------------------
  logic [PhaseW-1:0] phase_q;
  logic [6:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) since_q <= 7'(LWb);
    else if (mine_now) since_q <= 7'd1;
    else if (since_q < 7'(LWb)) since_q <= since_q + 1'b1;
  end

  always_comb begin
    if (rst_n && slot.valid) a_issue_phase : assert (phase_q == '0);
    if (rst_n && mine_now) a_spacing : assert (since_q >= 7'(LWb));
    if (rst_n && slot.valid) a_issue_channel : assert (32'(slot.slot.ch) < Channels);
  end

  // ---------------------------------------------------------------------------
  // Segment shadows of the watched channel
  // ---------------------------------------------------------------------------
  logic [NumSeg-1:0][SegW-1:0] shadow_q;
  logic [NumSeg-1:0] shadow_valid_q = '0;
  logic [SegW-1:0] saved_q;
  logic saved_row_valid_q = 1'b0;
  logic saved_flag_q;
  logic coef_written_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSeg; s++) begin
      if (rst_n && mine_at(SegWr[s]) && seg_wr_valid[s]) begin
        shadow_q[s] <= seg_wr_data[s];
        shadow_valid_q[s] <= 1'b1;
      end
    end

    coef_written_q <= rst_n && mine_at(TCoefWr) && seg_wr_valid[SegCoef];
    if (rst_n && mine_at(TCoefSave) && keep_q[TCoefSave-1] && coef_written_q) begin
      saved_q <= shadow_q[SegCoef];
      saved_row_valid_q <= 1'b1;
    end

    if (!rst_n) saved_flag_q <= 1'b0;
    else if (mode.restart[watch]) saved_flag_q <= 1'b0;
    else if (mine_at(TCoefSave) && save_q[TCoefSave-1]) saved_flag_q <= 1'b1;
    else if (mine_at(TCoefSave) && init_q[TCoefSave-1]) saved_flag_q <= 1'b0;
  end

  for (genvar s = 0; s < NumSeg; s++) begin : g_seg
    always_comb begin
      if (rst_n) a_read_valid : assert (seg_rd_valid[s] == any_at(SegRd[s] + 1));
      if (rst_n && mine_at(SegRd[s] + 1)) begin
        if (s == SegCoef && restore_q[SegRd[s]]) begin
          if (saved_row_valid_q) a_read_saved : assert (seg_rd_data[s] == saved_q);
        end else if (shadow_valid_q[s]) begin
          a_read_row : assert (seg_rd_data[s] == shadow_q[s]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) a_saved_valid : assert (mode.saved_valid[watch] == saved_flag_q);
  end

endmodule
