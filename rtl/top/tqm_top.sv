// =============================================================================
// tqm_top.sv : Tanzanite-QAM demodulator top level
// =============================================================================

module tqm_top
  import tqm_pkg::*;
#(
`ifdef TQM_NO_CROSS
    parameter bit CrossEn    = 1'b0,
`else
    parameter bit CrossEn    = 1'b1,
`endif
`ifdef TQM_NO_SNAPSHOT
    parameter bit SnapshotEn = 1'b0
`else
    parameter bit SnapshotEn = 1'b1
`endif
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input  logic             s_axis_tvalid,
    output logic             s_axis_tready,
    input  logic [2*InW-1:0] s_axis_tdata,
    input  logic [  ChW-1:0] s_axis_tid,

    // output stream
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [OutDataW-1:0] m_axis_tdata,

    // registers
    input  logic             psel,
    input  logic             penable,
    input  logic             pwrite,
    input  logic [AddrW-1:0] paddr,
    input  logic [     31:0] pwdata,
    input  logic [      3:0] pstrb,
    input  logic [      2:0] pprot,
    output logic [     31:0] prdata,
    output logic             pready,
    output logic             pslverr,
    output logic             irq
);

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------
  tqm_csr_if csr_link ();
  tqm_mode_if mode_link ();
  tqm_slot_if slot_link ();
  tqm_win_if win_link ();
  tqm_mixwin_if mixwin_link ();
  tqm_need_if need_link ();
  tqm_pair_if interp_link ();
  tqm_pair_if mf_link ();
  tqm_pair_if scaled_link ();
  tqm_gate_if gate_link ();
  tqm_eqout_if eqout_link ();
  tqm_cplx_if equalized_link ();
  tqm_slc_if slc_link ();
  tqm_err_if err_link ();
  tqm_coarse_if coarse_link ();
  tqm_met_if met_link ();
  tqm_beat_if beat_link ();
  tqm_snap_if snap_link ();

  tqm_seg_if #(.Width(tqm_tim_pkg::TimCtxW)) seg_tim ();
  tqm_seg_if #(.Width(tqm_tim_pkg::TimLineW)) seg_line ();
  tqm_seg_if #(.Width(tqm_agc_pkg::AgcCtxW)) seg_agc ();
  tqm_seg_if #(.Width(tqm_eq_pkg::EqCtxW)) seg_eq ();
  tqm_seg_if #(.Width(tqm_eq_pkg::EqLineW)) seg_eq_line ();
  tqm_seg_if #(.Width(tqm_eq_pkg::CoefRowW)) seg_coef ();
  tqm_seg_if #(.Width(tqm_car_pkg::CarCtxW)) seg_car ();
  tqm_seg_if #(.Width(tqm_slc_pkg::SlcCtxW)) seg_slc ();
  tqm_seg_if #(.Width(tqm_sup_pkg::SupCtxW)) seg_sup ();

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  tqm_reg #(
      .CrossEn   (CrossEn),
      .SnapshotEn(SnapshotEn)
  ) u_reg (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .csr    (csr_link.regs),
      .snap   (snap_link.regs)
  );

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  if (SnapshotEn) begin : g_snap
    tqm_snap u_snap (
        .clk       (clk),
        .rst_n     (rst_n),
        .slot      (slot_link.dst),
        .coef_valid(seg_coef.wr_valid),
        .coef_row  (seg_coef.wr_data),
        .beat      (beat_link.dst),
        .ctl       (snap_link.snap)
    );
  end else begin : g_no_snap
    // Control words of the register block have no reader in this build
    logic unused_snap;
    assign unused_snap       = ^{snap_link.start, snap_link.ch, snap_link.rd_addr};
    assign snap_link.busy    = 1'b0;
    assign snap_link.done    = 1'b0;
    assign snap_link.count   = '0;
    assign snap_link.rd_data = '0;
  end

  // ---------------------------------------------------------------------------
  // Scheduler, buffers, context store and output queues
  // ---------------------------------------------------------------------------
  tqm_ctx #(
      .TimW    (tqm_tim_pkg::TimCtxW),
      .LineW   (tqm_tim_pkg::TimLineW),
      .AgcW    (tqm_agc_pkg::AgcCtxW),
      .EqW     (tqm_eq_pkg::EqCtxW),
      .EqLineW (tqm_eq_pkg::EqLineW),
      .CoefRowW(tqm_eq_pkg::CoefRowW),
      .CarW    (tqm_car_pkg::CarCtxW),
      .SlcW    (tqm_slc_pkg::SlcCtxW),
      .SupW    (tqm_sup_pkg::SupCtxW)
  ) u_ctx (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_axis_tvalid),
      .s_ready    (s_axis_tready),
      .s_data     (s_axis_tdata),
      .s_id       (s_axis_tid),
      .m_valid    (m_axis_tvalid),
      .m_ready    (m_axis_tready),
      .m_data     (m_axis_tdata),
      .csr        (csr_link.ctx),
      .mode       (mode_link.ctx),
      .slot       (slot_link.src),
      .win        (win_link.buffer),
      .need       (need_link.dst),
      .beat       (beat_link.dst),
      .seg_tim    (seg_tim.store),
      .seg_line   (seg_line.store),
      .seg_agc    (seg_agc.store),
      .seg_eq     (seg_eq.store),
      .seg_eq_line(seg_eq_line.store),
      .seg_coef   (seg_coef.store),
      .seg_car    (seg_car.store),
      .seg_slc    (seg_slc.store),
      .seg_sup    (seg_sup.store)
  );

  // ---------------------------------------------------------------------------
  // Coarse mixer and timing recovery
  // ---------------------------------------------------------------------------
  tqm_car_mix u_mix (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot_link.dst),
      .win   (win_link.mix),
      .mixwin(mixwin_link.src),
      .need  (need_link.dst),
      .coarse(coarse_link.dst)
  );

  tqm_tim u_tim (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot_link.dst),
      .seg     (seg_tim.unit),
      .seg_line(seg_line.unit),
      .win     (win_link.req),
      .mixwin  (mixwin_link.dst),
      .interp  (interp_link.src),
      .mf      (mf_link.src),
      .scaled  (scaled_link.dst),
      .gate    (gate_link.dst),
      .need    (need_link.src),
      .met     (met_link.tim),
      .csr     (csr_link.tim)
  );

  // ---------------------------------------------------------------------------
  // Gain control
  // ---------------------------------------------------------------------------
  tqm_agc u_agc (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot_link.dst),
      .seg   (seg_agc.unit),
      .interp(interp_link.dst),
      .mf    (mf_link.dst),
      .scaled(scaled_link.src),
      .gate  (gate_link.src),
      .met   (met_link.agc)
  );

  // ---------------------------------------------------------------------------
  // Equalizer
  // ---------------------------------------------------------------------------
  tqm_eq u_eq (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot_link.dst),
      .seg_eq     (seg_eq.unit),
      .seg_eq_line(seg_eq_line.unit),
      .seg_coef   (seg_coef.unit),
      .scaled     (scaled_link.dst),
      .gate       (gate_link.dst),
      .err        (err_link.dst),
      .eqout      (eqout_link.src),
      .met        (met_link.eq)
  );

  // ---------------------------------------------------------------------------
  // Carrier recovery
  // ---------------------------------------------------------------------------
  tqm_car u_car (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot_link.dst),
      .mode  (mode_link.car),
      .seg   (seg_car.unit),
      .eqout (eqout_link.dst),
      .y     (equalized_link.src),
      .slc   (slc_link.dst),
      .err   (err_link.src),
      .gate  (gate_link.dst),
      .coarse(coarse_link.src),
      .met   (met_link.car)
  );

  // ---------------------------------------------------------------------------
  // Slicer
  // ---------------------------------------------------------------------------
  tqm_slc #(
      .CrossEn(CrossEn)
  ) u_slc (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_link.dst),
      .seg  (seg_slc.unit),
      .y    (equalized_link.dst),
      .res  (slc_link.src),
      .gate (gate_link.dst),
      .met  (met_link.slc)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  tqm_sup u_sup (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_link.dst),
      .seg  (seg_sup.unit),
      .met  (met_link.sup),
      .gate (gate_link.dst),
      .slc  (slc_link.dst),
      .mode (mode_link.sup),
      .csr  (csr_link.sup),
      .beat (beat_link.src)
  );

endmodule
