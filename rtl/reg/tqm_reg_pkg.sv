// =============================================================================
// tqm_reg_pkg.sv : register word packing and reset values
// =============================================================================

package tqm_reg_pkg;
  import tqm_pkg::*;

  // verilog_format: off
  localparam int unsigned CfgWords = 12;
  localparam int unsigned CntWords = 9;
  // verilog_format: on

  // Counter index within a channel, counters start at StatDrops
  typedef enum logic [3:0] {
    CntDrops     = 4'd0,
    CntOverflows = 4'd1,
    CntLockLoss  = 4'd2,
    CntWarm      = 4'd3,
    CntCold      = 4'd4,
    CntDiverge   = 4'd5,
    CntPhaseJump = 4'd6,
    CntImpulse   = 4'd7,
    CntLocks     = 4'd8
  } cnt_e;

  // Sticky bits of a channel
  // verilog_format: off
  localparam int unsigned StickyOverflow = 0;
  localparam int unsigned StickyDrop     = 1;
  localparam int unsigned StickySaturate = 2;
  localparam int unsigned StickyLockLoss = 3;
  localparam int unsigned StickyImpulse  = 4;
  localparam int unsigned StickyW        = 5;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Reset configuration of a channel
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [31:0] RstMode       = 32'h1620_0404;
  localparam logic [31:0] RstTimStep    = 32'h0200_0000;
  localparam logic [31:0] RstRateRatio  = 32'h0000_4000;
  localparam logic [31:0] RstTimGain    = 32'h120A_1008;
  localparam logic [31:0] RstCarGain    = 32'h0BE0_0CA5;
  localparam logic [31:0] RstAdapt      = 32'h1F0A_19D0;
  localparam logic [31:0] RstLockMer    = 32'h1D00_1B00;
  localparam logic [31:0] RstLockErr    = 32'h0AD4_0DA2;
  localparam logic [31:0] RstTimeout    = 32'h0000_0020;
  localparam logic [31:0] RstSweepRange = 32'h0000_0000;
  localparam logic [31:0] RstSweepDwell = 32'h0000_0000;
  localparam logic [31:0] RstFreeze     = 32'h0030_4003;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Word packing
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] cfg_read(input cfg_t cfg, input logic [3:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      4'd0: begin
        data = {
          3'd0,
          cfg.mode.dfe_cma_shift,
          cfg.mode.dfe_limit,
          4'd0,
          cfg.mode.main_tap,
          2'd0,
          cfg.mode.mf_bank,
          1'b0,
          cfg.mode.qam
        };
      end
      4'd1: data = cfg.tim_step;
      4'd2: data = {16'd0, cfg.rate_ratio};
      4'd3: begin
        data = {
          3'd0,
          cfg.tim_gain.ki_lock_shift,
          3'd0,
          cfg.tim_gain.kp_lock_shift,
          3'd0,
          cfg.tim_gain.ki_shift,
          3'd0,
          cfg.tim_gain.kp_shift
        };
      end
      4'd4: begin
        data = {
          3'd0,
          cfg.car_gain.ki_shift,
          cfg.car_gain.ki_mant,
          3'd0,
          cfg.car_gain.kp_shift,
          cfg.car_gain.kp_mant
        };
      end
      4'd5: begin
        data = {
          3'd0,
          cfg.adapt.offload_shift,
          4'd0,
          cfg.adapt.agc_shift,
          1'b0,
          cfg.adapt.mu_dfe_shift,
          cfg.adapt.mu_ffe_shift,
          cfg.adapt.mu_cma_shift
        };
      end
      4'd6: data = {cfg.lock.save_mer, cfg.lock.lock_mer};
      4'd7: data = {cfg.lock.loss_err, cfg.lock.acq_err};
      4'd8: data = {16'd0, cfg.lock.track_timeout};
      4'd9: data = {cfg.sweep.step, cfg.sweep.range};
      4'd10: data = {16'd0, cfg.sweep.dwell};
      4'd11: data = {8'd0, cfg.freeze.hangover, cfg.freeze.max_len, cfg.freeze.imp_shift};
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic cfg_t cfg_write(input cfg_t cfg, input logic [3:0] word,
                                     input logic [31:0] data);
    cfg_t next;
    next = cfg;
    case (word)
      4'd0: begin
        next.mode.qam           = qam_e'(data[2:0]);
        next.mode.mf_bank       = data[5:4];
        next.mode.main_tap      = data[11:8];
        next.mode.dfe_limit     = data[23:16];
        next.mode.dfe_cma_shift = data[28:24];
      end
      4'd1:    next.tim_step = data;
      4'd2:    next.rate_ratio = data[15:0];
      4'd3: begin
        next.tim_gain.kp_shift      = data[4:0];
        next.tim_gain.ki_shift      = data[12:8];
        next.tim_gain.kp_lock_shift = data[20:16];
        next.tim_gain.ki_lock_shift = data[28:24];
      end
      4'd4: begin
        next.car_gain.kp_mant  = data[7:0];
        next.car_gain.kp_shift = data[12:8];
        next.car_gain.ki_mant  = data[23:16];
        next.car_gain.ki_shift = data[28:24];
      end
      4'd5: begin
        next.adapt.mu_cma_shift  = data[4:0];
        next.adapt.mu_ffe_shift  = data[9:5];
        next.adapt.mu_dfe_shift  = data[14:10];
        next.adapt.agc_shift     = data[19:16];
        next.adapt.offload_shift = data[28:24];
      end
      4'd6: begin
        next.lock.lock_mer = data[15:0];
        next.lock.save_mer = data[31:16];
      end
      4'd7: begin
        next.lock.acq_err  = data[15:0];
        next.lock.loss_err = data[31:16];
      end
      4'd8:    next.lock.track_timeout = data[15:0];
      4'd9: begin
        next.sweep.range = data[15:0];
        next.sweep.step  = data[31:16];
      end
      4'd10:   next.sweep.dwell = data[15:0];
      4'd11: begin
        next.freeze.imp_shift = data[3:0];
        next.freeze.max_len   = data[15:4];
        next.freeze.hangover  = data[23:16];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg = cfg_write(cfg, 4'd0, RstMode);
    cfg = cfg_write(cfg, 4'd1, RstTimStep);
    cfg = cfg_write(cfg, 4'd2, RstRateRatio);
    cfg = cfg_write(cfg, 4'd3, RstTimGain);
    cfg = cfg_write(cfg, 4'd4, RstCarGain);
    cfg = cfg_write(cfg, 4'd5, RstAdapt);
    cfg = cfg_write(cfg, 4'd6, RstLockMer);
    cfg = cfg_write(cfg, 4'd7, RstLockErr);
    cfg = cfg_write(cfg, 4'd8, RstTimeout);
    cfg = cfg_write(cfg, 4'd9, RstSweepRange);
    cfg = cfg_write(cfg, 4'd10, RstSweepDwell);
    cfg = cfg_write(cfg, 4'd11, RstFreeze);
    return cfg;
  endfunction

  // A mode word is refused for a constellation this build cannot slice
  function automatic logic mode_ok(input logic [2:0] code, input logic cross_en);
    if (code > 3'd4) return 1'b0;
    if (!cross_en && (code == QAM32 || code == QAM128)) return 1'b0;
    return 1'b1;
  endfunction

  // Timing steps outside 1.25 to 10 samples per half symbol are refused
  // verilog_format: off
  localparam logic [31:0] TimStepMin = 32'h0140_0000;
  localparam logic [31:0] TimStepMax = 32'h0A00_0000;
  // verilog_format: on

  function automatic logic step_ok(input logic [31:0] data);
    return data >= TimStepMin && data <= TimStepMax;
  endfunction

  function automatic logic [15:0] sat_inc(input logic [15:0] value, input logic event_in);
    if (!event_in || value == 16'hFFFF) return value;
    return value + 16'd1;
  endfunction

endpackage
