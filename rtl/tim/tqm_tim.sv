// =============================================================================
// tqm_tim.sv : timing recovery
// =============================================================================

module tqm_tim
  import tqm_pkg::*;
  import tqm_tim_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tqm_slot_if.dst   slot,
          tqm_seg_if.unit   seg,
          tqm_seg_if.unit   seg_line,
          tqm_win_if.req    win,
          tqm_mixwin_if.dst mixwin,
          tqm_pair_if.src   interp,
          tqm_pair_if.src   mf,
          tqm_pair_if.dst   scaled,
          tqm_gate_if.dst   gate,
          tqm_need_if.src   need,
          tqm_met_if.tim    met,
          tqm_csr_if.tim    csr
);

  localparam int unsigned BankW = $clog2(MfBanks);
  localparam int unsigned IntW = PosW - FracW;  // integer part of a position

  typedef struct packed {
    logic [PosW-1:0]  tim_step;
    logic [BankW-1:0] bank;
    logic [GainW-1:0] kp_shift;
    logic [GainW-1:0] ki_shift;
  } slot_cfg_t;

  typedef struct packed {
    logic [NeedW-1:0] consumed;
    logic [FracW-1:0] frac;
  } acct_t;

  // ---------------------------------------------------------------------------
  // Slot valid chain
  // ---------------------------------------------------------------------------
  logic [TNeed:0] vld;

  assign vld[0] = slot.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vld[TNeed:1] <= '0;
    end else begin
      vld[TNeed:1] <= vld[TNeed-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  slot_cfg_t cfg_s1;
  logic      init_s1;

  always_ff @(posedge clk) begin
    if (vld[0]) begin
      cfg_s1.tim_step <= slot.slot.cfg.tim_step;
      cfg_s1.bank     <= slot.slot.cfg.mode.mf_bank;
      // Narrower loop once the channel is locked
      if (slot.slot.mode.state == SUP_LOCKED) begin
        cfg_s1.kp_shift <= slot.slot.cfg.tim_gain.kp_lock_shift;
        cfg_s1.ki_shift <= slot.slot.cfg.tim_gain.ki_lock_shift;
      end else begin
        cfg_s1.kp_shift <= slot.slot.cfg.tim_gain.kp_shift;
        cfg_s1.ki_shift <= slot.slot.cfg.tim_gain.ki_shift;
      end
      init_s1 <= slot.slot.init;
    end
  end

  logic [ PosW-1:0] tim_step_late;
  logic [BankW-1:0] bank_late;
  logic [GainW-1:0] kp_late, ki_late;

  logic [PosW-1:0] step_cfg_stage[8];

  tqm_hold #(
      .data_t(logic [PosW-1:0]),
      .Depth (8)
  ) u_hold_step_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[4]),
      .d    (cfg_s1.tim_step),
      .stage(step_cfg_stage)
  );

  assign tim_step_late = step_cfg_stage[7];

  logic [BankW-1:0] bank_stage[4];

  tqm_hold #(
      .data_t(logic [BankW-1:0]),
      .Depth (4)
  ) u_hold_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[4]),
      .d    (cfg_s1.bank),
      .stage(bank_stage)
  );

  assign bank_late = bank_stage[3];

  logic [2*GainW-1:0] gain_stage[7];

  tqm_hold #(
      .data_t(logic [2*GainW-1:0]),
      .Depth (7)
  ) u_hold_gain (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[4]),
      .d    ({cfg_s1.kp_shift, cfg_s1.ki_shift}),
      .stage(gain_stage)
  );

  assign {kp_late, ki_late} = gain_stage[6];

  // ---------------------------------------------------------------------------
  // Context read, reset values on init
  // ---------------------------------------------------------------------------
  tim_ctx_t ctx_rd, ctx;

  assign ctx_rd = seg.rd_data;

  always_comb begin
    ctx = ctx_rd;
    if (init_s1) begin
      ctx      = '0;
      ctx.step = cfg_s1.tim_step;
    end
  end

  integ_t integ_late;
  cplx_t  prev_late;

  integ_t integ_stage[8];

  tqm_hold #(
      .data_t(integ_t),
      .Depth (8)
  ) u_hold_integ (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[1]),
      .d    (ctx.integ),
      .stage(integ_stage)
  );

  assign integ_late = integ_stage[7];

  cplx_t prev_stage[7];

  tqm_hold #(
      .data_t(cplx_t),
      .Depth (7)
  ) u_hold_prev (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[1]),
      .d    (ctx.prev),
      .stage(prev_stage)
  );

  assign prev_late = prev_stage[6];

  // ---------------------------------------------------------------------------
  // Line read, reset values on init
  // ---------------------------------------------------------------------------
  logic  init_line;
  line_t line;
  used_t line_used;

  logic  init_stage[5];

  tqm_hold #(
      .data_t(logic),
      .Depth (5)
  ) u_hold_init (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[1]),
      .d    (init_s1),
      .stage(init_stage)
  );

  assign init_line = init_stage[4];

  assign line = line_t'(init_line ? '0 : seg_line.rd_data);

  always_ff @(posedge clk) begin
    if (vld[TLineRd+1]) begin
      line_used <= line[LineLen-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Sample positions
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] pos_mid, pos_on, step_s2;

  always_ff @(posedge clk) begin
    if (vld[1]) begin
      pos_mid <= PosW'(ctx.frac) + ctx.step;
      step_s2 <= ctx.step;
    end
    if (vld[2]) begin
      pos_on <= pos_mid + step_s2;
    end
  end

  // Window requests
  logic [IntW-1:0] int_mid, int_on;

  assign int_mid = pos_mid[FracW+:IntW];
  assign int_on = pos_on[FracW+:IntW];

  assign win.req_valid = vld[3] | vld[4];
  assign win.req_off = vld[3] ? WinOffW'(int_mid - 1'b1) : WinOffW'(int_on - 1'b1);

  // Phases
  logic [MuW-1:0] mu_mid, mu_on;

  always_ff @(posedge clk) begin
    if (vld[5]) begin
      mu_mid <= pos_mid[FracW-MuW+:MuW];
    end
    if (vld[6]) begin
      mu_on <= pos_on[FracW-MuW+:MuW];
    end
  end

  // Sample accounting
  acct_t acct, acct_late;

  assign acct.consumed = NeedW'(int_on);
  assign acct.frac     = pos_on[FracW-1:0];

  acct_t acct_stage[8];

  tqm_hold #(
      .data_t(acct_t),
      .Depth (8)
  ) u_hold_acct (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[6]),
      .d    (acct),
      .stage(acct_stage)
  );

  assign acct_late = acct_stage[7];

  // ---------------------------------------------------------------------------
  // Interpolator
  // ---------------------------------------------------------------------------
  cplx_t z, z_mid;

  tqm_tim_farrow u_farrow (
      .clk(clk),
      .smp(mixwin.smp),
      .mu (vld[10] ? mu_on : mu_mid),
      .z  (z)
  );

  always_ff @(posedge clk) begin
    if (vld[18]) begin
      z_mid <= z;
    end
  end

  assign interp.valid    = vld[19];
  assign interp.pair.mid = z_mid;
  assign interp.pair.on  = z;

  // ---------------------------------------------------------------------------
  // Matched filter, mid vector in cycle 18 and on-time vector in cycle 19
  // ---------------------------------------------------------------------------
  mf_vec_t                             mf_in;
  logic    [MfUnique-1:0][MfCoefW-1:0] coef;
  cplx_t f, f_mid;

  always_comb begin
    mf_in[0] = z;
    if (vld[19]) begin
      mf_in[1] = z_mid;
      for (int k = 2; k < MfTaps; k++) begin
        mf_in[k] = line_used[k-2];
      end
    end else begin
      for (int k = 1; k < MfTaps; k++) begin
        mf_in[k] = line[k-1];
      end
    end
  end

  // The bank is held from cycle 17, so the selection is registered a cycle
  // ahead of the coefficient digits in the filter.
  always_ff @(posedge clk) begin
    if (vld[17]) begin
      coef <= csr.mf_coef[bank_late];
    end
  end

  tqm_tim_mf u_mf (
      .clk      (clk),
      .u        (mf_in),
      .coef     (coef),
      .coef_load(vld[18]),
      .f        (f)
  );

  always_ff @(posedge clk) begin
    if (vld[25]) begin
      f_mid <= f;
    end
  end

  assign mf.valid    = vld[26];
  assign mf.pair.mid = f_mid;
  assign mf.pair.on  = f;

  // ---------------------------------------------------------------------------
  // Detector and loop
  // ---------------------------------------------------------------------------
  logic  freeze_late;
  cplx_t y_on_late;
  integ_t integ_next, integ_hold, tim_freq;
  logic [PosW-1:0] step_next;
  logic [NeedW-1:0] need_count;

  logic freeze_stage[3];

  tqm_hold #(
      .data_t(logic),
      .Depth (3)
  ) u_hold_freeze (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[24]),
      .d    (gate.valid & gate.gate.freeze),
      .stage(freeze_stage)
  );

  assign freeze_late = freeze_stage[2];

  cplx_t y_on_stage[2];

  tqm_hold #(
      .data_t(cplx_t),
      .Depth (2)
  ) u_hold_y_on (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[29]),
      .d    (scaled.pair.on),
      .stage(y_on_stage)
  );

  assign y_on_late = y_on_stage[1];

  tqm_tim_loop u_loop (
      .clk       (clk),
      .scaled    (scaled.pair),
      .prev      (prev_late),
      .kp_shift  (kp_late),
      .ki_shift  (ki_late),
      .freeze    (freeze_late),
      .integ     (integ_late),
      .tim_step  (tim_step_late),
      .frac_next (acct_late.frac),
      .integ_next(integ_next),
      .step_next (step_next),
      .need      (need_count)
  );

  always_ff @(posedge clk) begin
    if (vld[34]) begin
      integ_hold <= integ_next;
    end
  end

  integ_t met_stage[3];

  tqm_hold #(
      .data_t(integ_t),
      .Depth (3)
  ) u_hold_met (
      .clk  (clk),
      .rst_n(rst_n),
      .start(vld[38]),
      .d    (integ_hold),
      .stage(met_stage)
  );

  assign tim_freq = met_stage[2];

  assign met.tim_freq = $unsigned(tim_freq);

  // ---------------------------------------------------------------------------
  // Line write, straight after the on-time vector
  // ---------------------------------------------------------------------------
  assign seg_line.wr_valid = vld[TLineWr];
  assign seg_line.wr_data = {line_used[LineLen-3:0], z_mid, z};

  // ---------------------------------------------------------------------------
  // Context write and sample accounting
  // ---------------------------------------------------------------------------
  tim_ctx_t             ctx_wr;
  logic     [NeedW-1:0] consumed;

  always_ff @(posedge clk) begin
    if (vld[37]) begin
      ctx_wr.prev  <= y_on_late;
      ctx_wr.integ <= integ_hold;
      ctx_wr.step  <= step_next;
      ctx_wr.frac  <= acct_late.frac;
      consumed     <= acct_late.consumed;
    end
  end

  assign seg.wr_valid  = vld[TTimWr];
  assign seg.wr_data   = ctx_wr;

  assign need.valid    = vld[TNeed];
  assign need.consumed = consumed;
  assign need.need     = need_count;

endmodule
