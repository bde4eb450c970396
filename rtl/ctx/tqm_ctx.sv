// =============================================================================
// tqm_ctx.sv : channel scheduler and context store
// =============================================================================

module tqm_ctx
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
    input  logic                            clk,
    input  logic                            rst_n,
    // input stream
    input  logic                            s_valid,
    output logic                            s_ready,
    input  logic             [   2*InW-1:0] s_data,
    input  logic             [     ChW-1:0] s_id,
    // output stream
    output logic                            m_valid,
    input  logic                            m_ready,
    output logic             [OutDataW-1:0] m_data,
    // units
           tqm_csr_if.ctx                   csr,
           tqm_mode_if.ctx                  mode,
           tqm_slot_if.src                  slot,
           tqm_win_if.buffer                win,
           tqm_need_if.dst                  need,
           tqm_beat_if.dst                  beat,
           tqm_seg_if.store                 seg_tim,
           tqm_seg_if.store                 seg_line,
           tqm_seg_if.store                 seg_agc,
           tqm_seg_if.store                 seg_eq,
           tqm_seg_if.store                 seg_eq_line,
           tqm_seg_if.store                 seg_coef,
           tqm_seg_if.store                 seg_car,
           tqm_seg_if.store                 seg_slc,
           tqm_seg_if.store                 seg_sup
);

  logic [PhaseW-1:0] phase;
  logic issue_valid;
  slot_t issue_slot;
  rec_t issue;
  rec_t [RecDepth-1:0] hist;
  logic [Channels-1:0] restart_due;
  logic [Channels-1:0] restart_run;
  logic [Channels-1:0] sample_ok;
  logic [Channels-1:0] init_next;
  logic [Channels-1:0] saved_valid;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  tqm_ctx_sched #(
      .Channels(Channels)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .hist        (hist),
      .enable      (csr.enable),
      .restart_req (csr.restart_req),
      .cfg         (csr.cfg),
      .mode        (mode.mode),
      .mode_save   (mode.save),
      .mode_restore(mode.restore),
      .mode_first  (mode.first),
      .sample_ok   (sample_ok),
      .init_next   (init_next),
      .issue_valid (issue_valid),
      .issue_slot  (issue_slot),
      .restart_due (restart_due),
      .restart_run (restart_run)
  );

  assign slot.valid = issue_valid;
  assign slot.slot = issue_slot;

  assign issue.valid = issue_valid;
  assign issue.ch = issue_slot.ch;
  assign issue.init = issue_slot.init;
  assign issue.restore = issue_slot.restore;
  assign issue.save = issue_slot.save;

  tqm_ctx_rec u_rec (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .issue(issue),
      .hist (hist)
  );

  // ---------------------------------------------------------------------------
  // Restart strobes
  // ---------------------------------------------------------------------------
  always_comb begin
    csr.restart_done = '0;
    mode.restart = '0;
    mode.saved_valid = '0;
    csr.restart_done[Channels-1:0] = restart_run;
    mode.restart[Channels-1:0] = restart_run;
    mode.saved_valid[Channels-1:0] = saved_valid;
  end

  // ---------------------------------------------------------------------------
  // Input stage and sample buffer
  // ---------------------------------------------------------------------------
  tqm_ctx_in #(
      .Channels(Channels)
  ) u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .hist          (hist),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .s_id          (s_id),
      .enable        (csr.enable),
      .cfg_shadow    (csr.cfg_shadow),
      .cfg           (csr.cfg),
      .init_next     (init_next),
      .restart_due   (restart_due),
      .sample_ok     (sample_ok),
      .ev_disabled   (csr.ev_disabled),
      .ev_overflow   (csr.ev_overflow),
      .ev_overflow_ch(csr.ev_overflow_ch),
      .win_req_valid (win.req_valid),
      .win_req_off   (win.req_off),
      .win_rsp_valid (win.rsp_valid),
      .win_rsp_off   (win.rsp_off),
      .win_rsp_smp   (win.rsp_smp),
      .need_valid    (need.valid),
      .need_consumed (need.consumed),
      .need_need     (need.need)
  );

  // ---------------------------------------------------------------------------
  // Context store
  // ---------------------------------------------------------------------------
  tqm_ctx_store #(
      .TimW    (TimW),
      .LineW   (LineW),
      .AgcW    (AgcW),
      .EqW     (EqW),
      .EqLineW (EqLineW),
      .CoefRowW(CoefRowW),
      .CarW    (CarW),
      .SlcW    (SlcW),
      .SupW    (SupW),
      .Channels(Channels)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .issue      (issue),
      .restart_run(restart_run),
      .saved_valid(saved_valid),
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
  // Output queues
  // ---------------------------------------------------------------------------
  tqm_ctx_outq #(
      .Channels(Channels)
  ) u_outq (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .hist      (hist),
      .beat_valid(beat.valid),
      .beat      (beat.beat),
      .m_valid   (m_valid),
      .m_ready   (m_ready),
      .m_data    (m_data),
      .ev_drop   (csr.ev_drop),
      .ev_drop_ch(csr.ev_drop_ch)
  );

endmodule
