// =============================================================================
// tqm_ctx_store.sv : context segments and saved coefficient rows
// =============================================================================

module tqm_ctx_store
  import tqm_pkg::*;
  import tqm_ctx_pkg::*;
#(
    parameter int unsigned TimW     = 8,
    parameter int unsigned LineW    = 8,
    parameter int unsigned AgcW     = 8,
    parameter int unsigned EqW      = 8,
    parameter int unsigned EqLineW  = 8,
    parameter int unsigned CoefRowW = 8,
    parameter int unsigned CarW     = 8,
    parameter int unsigned SlcW     = 8,
    parameter int unsigned SupW     = 8,
    parameter int unsigned Channels = NumCh
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic            [  PhaseW-1:0] phase,
    input  rec_t                           issue,
    input  logic            [Channels-1:0] restart_run,
    output logic            [Channels-1:0] saved_valid,
           tqm_seg_if.store                seg_tim,
           tqm_seg_if.store                seg_line,
           tqm_seg_if.store                seg_agc,
           tqm_seg_if.store                seg_eq,
           tqm_seg_if.store                seg_eq_line,
           tqm_seg_if.store                seg_coef,
           tqm_seg_if.store                seg_car,
           tqm_seg_if.store                seg_slc,
           tqm_seg_if.store                seg_sup
);

  localparam int unsigned CoefRows = 2 * Channels;
  localparam int unsigned CoefAddrW = $clog2(CoefRows);
  localparam int unsigned CoefRdIdx = rec_index(TCoefRd);
  localparam int unsigned CoefWrIdx = rec_index(TCoefWr);
  localparam int unsigned SaveIdx = rec_index(TCoefSave);

  // ---------------------------------------------------------------------------
  // Own slot record
  // ---------------------------------------------------------------------------
  rec_t [RecDepth-1:0] hist;

  tqm_ctx_rec u_rec (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .issue(issue),
      .hist (hist)
  );

  // ---------------------------------------------------------------------------
  // Segments with one row per channel
  // ---------------------------------------------------------------------------
  tqm_ctx_seg #(
      .Width   (TimW),
      .Channels(Channels),
      .RdOff   (TTimRd),
      .WrOff   (TTimWr)
  ) u_tim (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_tim)
  );

  tqm_ctx_seg #(
      .Width   (LineW),
      .Channels(Channels),
      .RdOff   (TLineRd),
      .WrOff   (TLineWr)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_line)
  );

  tqm_ctx_seg #(
      .Width   (AgcW),
      .Channels(Channels),
      .RdOff   (TAgcRd),
      .WrOff   (TAgcWr)
  ) u_agc (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_agc)
  );

  tqm_ctx_seg #(
      .Width   (EqW),
      .Channels(Channels),
      .RdOff   (TEqRd),
      .WrOff   (TEqWr)
  ) u_eq (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_eq)
  );

  tqm_ctx_seg #(
      .Width   (EqLineW),
      .Channels(Channels),
      .RdOff   (TEqLineRd),
      .WrOff   (TEqLineWr)
  ) u_eq_line (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_eq_line)
  );

  tqm_ctx_seg #(
      .Width   (CarW),
      .Channels(Channels),
      .RdOff   (TCarRd),
      .WrOff   (TCarWr)
  ) u_car (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_car)
  );

  tqm_ctx_seg #(
      .Width   (SlcW),
      .Channels(Channels),
      .RdOff   (TSlcRd),
      .WrOff   (TSlcWr)
  ) u_slc (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_slc)
  );

  tqm_ctx_seg #(
      .Width   (SupW),
      .Channels(Channels),
      .RdOff   (TSupRd),
      .WrOff   (TSupWr)
  ) u_sup (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .hist (hist),
      .seg  (seg_sup)
  );

  // ---------------------------------------------------------------------------
  // Coefficients, live and saved rows
  // ---------------------------------------------------------------------------
  logic coef_rd_hit;
  logic [CoefAddrW-1:0] coef_rd_row;
  logic coef_wr_hit;
  logic save_slot;
  logic save_hit;
  logic hold_valid_q;
  logic [CoefRowW-1:0] hold_q;
  logic coef_rd_valid_q;
  logic coef_wr_en;
  logic [CoefAddrW-1:0] coef_wr_row;
  logic [CoefRowW-1:0] coef_wr_data;

  assign coef_rd_hit = (phase == slot_phase(TCoefRd)) && hist[CoefRdIdx].valid;
  assign coef_rd_row = hist[CoefRdIdx].restore ?
      CoefAddrW'(Channels) + CoefAddrW'(hist[CoefRdIdx].ch) : CoefAddrW'(hist[CoefRdIdx].ch);

  assign coef_wr_hit = seg_coef.wr_valid && (phase == slot_phase(TCoefWr)) && hist[CoefWrIdx].valid;

  assign save_slot = (phase == slot_phase(TCoefSave)) && hist[SaveIdx].valid;
  assign save_hit = save_slot && hold_valid_q && (hist[SaveIdx].save || hist[SaveIdx].init);

  // Keep the live row data for the saved row write one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) hold_valid_q <= 1'b0;
    else hold_valid_q <= coef_wr_hit;
  end

  always_ff @(posedge clk) begin
    if (coef_wr_hit) hold_q <= seg_coef.wr_data;
  end

  assign coef_wr_en = coef_wr_hit || save_hit;
  assign coef_wr_row = coef_wr_hit ? CoefAddrW'(hist[CoefWrIdx].ch) :
      CoefAddrW'(Channels) + CoefAddrW'(hist[SaveIdx].ch);
  assign coef_wr_data = coef_wr_hit ? seg_coef.wr_data : hold_q;

  tqm_ram_sp #(
      .Depth(CoefRows),
      .Width(CoefRowW)
  ) u_coef (
      .clk    (clk),
      .rd_en  (coef_rd_hit),
      .rd_addr(coef_rd_row),
      .rd_data(seg_coef.rd_data),
      .wr_en  (coef_wr_en),
      .wr_addr(coef_wr_row),
      .wr_data(coef_wr_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) coef_rd_valid_q <= 1'b0;
    else coef_rd_valid_q <= coef_rd_hit;
  end

  assign seg_coef.rd_valid = coef_rd_valid_q && rst_n;

  // ---------------------------------------------------------------------------
  // Saved-valid flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saved_valid <= '0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (restart_run[c]) begin
          saved_valid[c] <= 1'b0;
        end else if (save_slot && hist[SaveIdx].ch == ChW'(c)) begin
          if (hist[SaveIdx].save) saved_valid[c] <= 1'b1;
          else if (hist[SaveIdx].init) saved_valid[c] <= 1'b0;
        end
      end
    end
  end

endmodule
