// =============================================================================
// tqm_cover.sv : test plan cover points
// =============================================================================

// The context store points are bound into tqm_ctx, so that its unit
// testbench and the top-level tests count towards the same points. Restore
// slots are only requested by the unit testbench, because the sequencer ties
// its restore flags low.
module tqm_ctx_cover
  import tqm_pkg::*;
#(
    parameter int unsigned Channels = NumCh
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 issue_valid,
    input slot_t                issue_slot,
    input logic                 m_valid,
    input logic                 m_ready,
    input logic  [OutDataW-1:0] m_data
);

  // ---------------------------------------------------------------------------
  // Restart
  // ---------------------------------------------------------------------------
  logic restart_in_flight;
  logic restart_on_beat;

  assign restart_in_flight = |(u_sched.pending_q & u_sched.in_flight_q);
  assign restart_on_beat   = u_in.accept && u_in.restart_due[u_in.in_sel];

  restart_in_flight_c :
  cover property (@(posedge clk) disable iff (!rst_n) restart_in_flight);
  restart_on_beat_c :
  cover property (@(posedge clk) disable iff (!rst_n) restart_on_beat);

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  input_overflow_c :
  cover property (@(posedge clk) disable iff (!rst_n) u_in.beat && u_in.enabled && u_in.full);
  disabled_sample_c :
  cover property (@(posedge clk) disable iff (!rst_n) u_in.beat && !u_in.enabled);

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  logic  queue_full;
  beat_t out_beat;

  always_comb begin
    queue_full = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      if (u_outq.count_q[c] == ($bits(u_outq.count_q[c]))'(OutQDepth)) queue_full = 1'b1;
    end
  end

  assign out_beat = beat_t'(m_data);

  queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  queue_drop_c :
  cover property (@(posedge clk) disable iff (!rst_n) u_outq.do_drop);
  drop_flag_out_c :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && m_ready && out_beat.flags.drop);

  // ---------------------------------------------------------------------------
  // Slot kinds
  // ---------------------------------------------------------------------------
  init_slot_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_slot.init);
  save_slot_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_slot.save);
  restore_slot_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_slot.restore);
  freeze_slot_c :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_slot.mode.freeze);

endmodule

module tqm_cover
  import tqm_pkg::*;
#(
    parameter bit CrossEn = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pwrite,
    input logic [AddrW-1:0] paddr,
    input logic [     31:0] pwdata,
    input logic [      3:0] pstrb,
    input logic             pslverr
);

  // Area codes of the register decoder
  localparam logic [2:0] AreaNone = 3'd0;
  localparam logic [2:0] AreaGlobal = 3'd1;
  localparam logic [2:0] AreaCfg = 3'd3;
  localparam logic [2:0] AreaStat = 3'd4;

  // ---------------------------------------------------------------------------
  // Constellations at the slicer
  // ---------------------------------------------------------------------------
  logic sliced;
  qam_e sliced_qam;

  assign sliced     = u_slc.y.valid;
  assign sliced_qam = u_slc.desc_q[10].qam;

  qam16_sliced_c :
  cover property (@(posedge clk) disable iff (!rst_n) sliced && sliced_qam == QAM16);
  qam32_sliced_c :
  cover property (@(posedge clk) disable iff (!rst_n) sliced && sliced_qam == QAM32);
  qam64_sliced_c :
  cover property (@(posedge clk) disable iff (!rst_n) sliced && sliced_qam == QAM64);
  qam128_sliced_c :
  cover property (@(posedge clk) disable iff (!rst_n) sliced && sliced_qam == QAM128);
  qam256_sliced_c :
  cover property (@(posedge clk) disable iff (!rst_n) sliced && sliced_qam == QAM256);

  // ---------------------------------------------------------------------------
  // Sequencer decisions
  // ---------------------------------------------------------------------------
  // The sequencer writes OFF, ACQUIRE, TRACK and LOCKED. WARM and COLD have
  // codes but no path that writes them.
  logic       decided;
  sup_state_e decision;

  assign decided  = u_sup.write;
  assign decision = u_sup.state_final;

  state_off_c :
  cover property (@(posedge clk) disable iff (!rst_n) decided && decision == SUP_OFF);
  state_acquire_c :
  cover property (@(posedge clk) disable iff (!rst_n) decided && decision == SUP_ACQUIRE);
  state_track_c :
  cover property (@(posedge clk) disable iff (!rst_n) decided && decision == SUP_TRACK);
  state_locked_c :
  cover property (@(posedge clk) disable iff (!rst_n) decided && decision == SUP_LOCKED);

  // ---------------------------------------------------------------------------
  // Refused APB transfers
  // ---------------------------------------------------------------------------
  // Address, direction, strobes and data hold through the access phase, so the
  // cause of an error is decoded again when pslverr is seen.
  logic [2:0] area;
  logic       readable;
  logic       writable;
  logic       full_write;
  logic       cfg_mode;
  logic       cfg_step;

  assign area       = 3'(u_reg.dec.area);
  assign readable   = u_reg.dec.readable;
  assign writable   = u_reg.dec.writable;
  assign full_write = pwrite && writable && pstrb == 4'hF;
  assign cfg_mode   = area == AreaCfg && paddr[5:2] == 4'd0;
  assign cfg_step   = area == AreaCfg && paddr[5:2] == 4'd1;

  err_misaligned_c :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && paddr[1:0] != 2'b00);
  err_unmapped_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && paddr[1:0] == 2'b00 && area == AreaNone);
  err_read_only_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && pwrite && area != AreaNone && !writable);
  err_write_only_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && !pwrite && area != AreaNone && !readable);
  err_strobe_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && pwrite && writable && pstrb != 4'hF);
  err_mode_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && full_write && cfg_mode && !tqm_reg_pkg::mode_ok(
      pwdata[2:0], CrossEn
  ));
  err_step_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      pslverr && full_write && cfg_step && !tqm_reg_pkg::step_ok(
      pwdata
  ));

  // ---------------------------------------------------------------------------
  // Clears that meet an event
  // ---------------------------------------------------------------------------
  logic       stat_clear;
  logic [5:0] word_offset;
  logic [3:0] word_index;
  logic       dis_clear;
  logic       count_clear_event;
  logic       irq_clear_event;

  assign word_offset = paddr[5:0] - StatDrops;
  assign word_index = word_offset[5:2];
  assign stat_clear  = u_reg.wr_en && area == AreaStat && paddr[5:0] >= StatDrops &&
                       32'(word_index) < tqm_reg_pkg::CntWords;
  assign dis_clear = u_reg.wr_en && area == AreaGlobal && paddr[7:0] == RegDisCount[7:0];

  assign count_clear_event = (stat_clear && u_reg.cnt_event[paddr[9:6]][word_index]) ||
                             (dis_clear && csr_link.ev_disabled);
  assign irq_clear_event = u_reg.wr_irq_status && |(u_reg.irq_event & pwdata[IrqW-1:0]);

  count_clear_event_c :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear_event);
  irq_clear_event_c :
  cover property (@(posedge clk) disable iff (!rst_n) irq_clear_event);

  // ---------------------------------------------------------------------------
  // Coverage data at the end of the run
  // ---------------------------------------------------------------------------
  // The harness has its own main, which does not write coverage data, so the
  // data is written from here when the model is finalized.
  import "DPI-C" function void tqm_cover_dump();

  final tqm_cover_dump();

endmodule

bind tqm_ctx tqm_ctx_cover #(
    .Channels(Channels)
) u_ctx_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue_valid(issue_valid),
    .issue_slot (issue_slot),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data)
);

bind tqm_top tqm_cover #(
    .CrossEn(CrossEn)
) u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pslverr(pslverr)
);
