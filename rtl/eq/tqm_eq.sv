// =============================================================================
// tqm_eq.sv : feed-forward and decision-feedback equalizer
// =============================================================================

module tqm_eq
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tqm_slot_if.dst  slot,
          tqm_seg_if.unit  seg_eq,
          tqm_seg_if.unit  seg_eq_line,
          tqm_seg_if.unit  seg_coef,
          tqm_pair_if.dst  scaled,
          tqm_gate_if.dst  gate,
          tqm_err_if.dst   err,
          tqm_eqout_if.src eqout,
          tqm_met_if.eq    met
);

  // A slot-rate register loaded at cycle 4k holds its slot for cycles 4k + 1
  // to 4k + 4, until the next slot reaches the same stage.
  localparam int unsigned NumDesc = LastLive / SlotCycles + 1;

  function automatic int unsigned desc_at(input int unsigned cycle);
    return (cycle - 1) / SlotCycles;
  endfunction

  // The write-back record is loaded at cycles 27, 31, ..., 47 and written
  // at 51.
  localparam int unsigned TCarry0 = TStepFfe;
  localparam int unsigned NumCarry = 6;

  // Slot fields seen at each stage
  localparam int unsigned DescRd = desc_at(TEqRd + 1);
  localparam int unsigned DescLineRd = desc_at(TEqLineRd + 1);
  localparam int unsigned DescEnergyLo = desc_at(TEnergyLo - 1);
  localparam int unsigned DescEnergyHi = desc_at(TEnergyHi - 1);
  localparam int unsigned DescEnergy = desc_at(TCarry0 + 2 * SlotCycles);
  localparam int unsigned DescStore = desc_at(TCarry0 + 5 * SlotCycles);
  localparam int unsigned DescWr = desc_at(TEqWr);
  localparam int unsigned DescStep = desc_at(TStepDfe);
  localparam int unsigned DescFold = desc_at(TFoldDfe);
  localparam int unsigned DescCma = desc_at(TZOut + 1);

  // ---------------------------------------------------------------------------
  // Slot valid per cycle
  // ---------------------------------------------------------------------------
  logic [LastLive:0] live;

  assign live[0] = slot.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) live[LastLive:1] <= '0;
    else live[LastLive:1] <= live[LastLive-1:0];
  end

  // ---------------------------------------------------------------------------
  // Slot fields
  // ---------------------------------------------------------------------------
  eq_desc_t desc[NumDesc];
  eq_desc_t desc_in;

  always_comb begin
    desc_in.seq_odd    = slot.slot.seq[0];
    desc_in.init       = slot.slot.init;
    desc_in.restore    = slot.slot.restore;
    desc_in.eq_mode    = slot.slot.mode.eq_mode;
    desc_in.dfe_on     = slot.slot.mode.dfe_on;
    desc_in.fine       = slot.slot.mode.fine;
    desc_in.main_tap   = slot.slot.cfg.mode.main_tap;
    desc_in.qam        = slot.slot.cfg.mode.qam;
    desc_in.mu_ffe     = slot.slot.cfg.adapt.mu_ffe_shift;
    desc_in.mu_cma     = slot.slot.cfg.adapt.mu_cma_shift;
    desc_in.mu_dfe     = slot.slot.cfg.adapt.mu_dfe_shift;
    desc_in.mu_dfe_cma = slot.slot.cfg.mode.dfe_cma_shift;
    desc_in.dfe_limit  = slot.slot.cfg.mode.dfe_limit;
  end

  // The fine step adds 1 to the shift, held at the largest shift
  function automatic logic [4:0] step_shift(input logic [5:0] shift, input logic fine);
    logic [6:0] sum;
    sum = {1'b0, shift} + {6'd0, fine};
    return sum[6:5] != '0 ? 5'd31 : sum[4:0];
  endfunction

  // A line entry is 16 times the decision it stands for, so the LMS shift of
  // the DFE grows by 4 to keep the meaning of its presets.
  function automatic logic [5:0] dfe_shift(input eq_mode_e mode, input logic [4:0] lms,
                                           input logic [4:0] cma);
    if (mode == EQ_LMS) return 6'(lms) + 6'(LmsDfeShift);
    return 6'(cma);
  endfunction

  always_ff @(posedge clk) begin
    if (live[0]) desc[0] <= desc_in;
    for (int unsigned k = 1; k < NumDesc; k++) begin
      if (live[SlotCycles*k]) desc[k] <= desc[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Context read
  // ---------------------------------------------------------------------------
  eq_ctx_t         ctx_rd;
  logic      [4:0] shift_ffe_q;
  logic      [4:0] shift_dfe_q;
  coef_row_t       coef_rd;
  coef_row_t       coef_in;
  coef_row_t       coef_reset;
  logic            freeze_q;

  always_comb begin
    coef_reset = '0;
    for (int tap = 0; tap < FfeTaps; tap++) begin
      if (desc[DescRd].main_tap == 4'(tap)) coef_reset.ffe[tap].i = CoefOne;
    end
  end

  // A restore slot reads the saved row, so the pending update is dropped
  eq_ctx_t                ctx_in;
  eq_line_t               line_in;
  dline_t   [DfeTaps-2:0] dline_rd;
  cplx_t    [FfeTaps-1:0] xline_rd;

  always_comb begin
    ctx_in = eq_ctx_t'(seg_eq.rd_data);
    if (desc[DescRd].restore) ctx_in.upd_en = 1'b0;
    if (desc[DescRd].init) ctx_in = '0;
  end

  assign line_in = desc[DescLineRd].init ? '0 : eq_line_t'(seg_eq_line.rd_data);

  assign coef_in = desc[DescRd].init ? coef_reset : coef_row_t'(seg_coef.rd_data);

  always_ff @(posedge clk) begin
    if (live[TEqRd+1]) ctx_rd <= ctx_in;
    // The oldest decision has no use after the DFE update products
    if (live[TEqLineRd+1]) begin
      dline_rd <= line_in.dline[DfeTaps-2:0];
      xline_rd <= line_in.xline;
    end
    // The step shifts follow the fine bit of the symbol whose error is applied
    if (live[TEqRd+2]) begin
      shift_ffe_q <= step_shift(
          6'((ctx_rd.upd_mode == EQ_LMS) ? desc[DescRd].mu_ffe : desc[DescRd].mu_cma),
          ctx_rd.upd_fine
      );
      shift_dfe_q <= step_shift(
          dfe_shift(ctx_rd.upd_mode, desc[DescRd].mu_dfe, desc[DescRd].mu_dfe_cma), ctx_rd.upd_fine
      );
    end
    if (live[TCoefRd+1]) begin
      coef_rd  <= coef_in;
      freeze_q <= gate.gate.freeze;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending update of the previous symbol
  // ---------------------------------------------------------------------------
  logic apply_dfe;
  logic apply_ffe;
  logic limit_dfe;

  assign apply_ffe = ctx_rd.upd_en && (ctx_rd.upd_mode == EQ_LMS || ctx_rd.upd_mode == EQ_CMA);
  assign apply_dfe = apply_ffe && ctx_rd.upd_dfe;
  assign limit_dfe = apply_dfe && ctx_rd.upd_mode == EQ_CMA;

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------
  // The two oldest samples leave the line once the FFE update products have
  // taken them. The line segment is written as soon as the new pair is in.
  dline_t   [DfeTaps-1:0] dline_q;
  cplx_t    [FfeTaps-3:0] xline_q;
  pair_t                  pair_q;
  eq_line_t               line_new;

  always_ff @(posedge clk) begin
    if (live[TCarry0]) begin
      dline_q[0]           <= ctx_rd.dfe_new;
      dline_q[DfeTaps-1:1] <= dline_rd;
      xline_q              <= xline_rd[FfeTaps-3:0];
    end
    if (live[TAgcOut]) pair_q <= scaled.pair;
  end

  always_comb begin
    line_new.dline              = dline_q;
    line_new.xline[0]           = pair_q.on;
    line_new.xline[1]           = pair_q.mid;
    line_new.xline[FfeTaps-1:2] = xline_q;
  end

  assign seg_eq_line.wr_valid = live[TEqLineWr];
  assign seg_eq_line.wr_data  = line_new;

  // ---------------------------------------------------------------------------
  // Write-back record
  // ---------------------------------------------------------------------------
  eq_carry_t            carry      [NumCarry];
  eq_carry_t            carry_in;
  coef_row_t            coef_new;
  logic                 coef_sat;
  logic      [MetW-1:0] energy;
  cplx_t                cma_err;
  logic      [MetW-1:0] cma_cost;
  cplx_t                z;
  logic      [  MetW:0] energy_sum;

  always_comb begin
    carry_in                 = '0;
    carry_in.ctx.energy_last = ctx_rd.energy_last;
    carry_in.ctx.energy_part = ctx_rd.energy_part;
    carry_in.ctx.cost        = ctx_rd.cost;
    carry_in.frozen          = freeze_q;
  end

  assign energy_sum = (MetW + 1)'(carry[1].ctx.energy_part) + (MetW + 1)'(energy);

  always_ff @(posedge clk) begin
    if (live[TCarry0]) carry[0] <= carry_in;

    if (live[TCarry0+SlotCycles]) begin
      carry[1]          <= carry[0];
      carry[1].coef_sat <= coef_sat;
    end

    if (live[TCarry0+2*SlotCycles]) begin
      carry[2] <= carry[1];
      if (desc[DescEnergy].seq_odd) begin
        carry[2].ctx.energy_last <= energy_sum[MetW] ? '1 : energy_sum[MetW-1:0];
      end else begin
        carry[2].ctx.energy_part <= energy;
      end
    end

    // The blind line entry is taken as z' arrives, and z' itself travels on
    // for the decision-directed one.
    if (live[TCarry0+3*SlotCycles]) begin
      carry[3]             <= carry[2];
      carry[3].z           <= z;
      carry[3].ctx.dfe_new <= dline_blind(z, desc[DescCma].qam);
    end

    if (live[TCarry0+4*SlotCycles]) carry[4] <= carry[3];

    if (live[TCarry0+5*SlotCycles]) begin
      carry[5]             <= carry[4];
      carry[5].ctx.cost    <= cma_cost;
      carry[5].ctx.err_ffe <= desc[DescStore].eq_mode == EQ_CMA ? cma_err : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context write
  // ---------------------------------------------------------------------------
  // The write data is left unregistered, because the store holds every write
  // to its flop arrays in a register before the row is written.
  cplx_t   err_ffe_q;
  dline_t  dfe_lms_q;
  eq_ctx_t ctx_wr;

  always_ff @(posedge clk) begin
    if (live[TErr]) err_ffe_q <= err.ffe;
    if (live[TErr+1]) dfe_lms_q <= dline_lms(carry[5].z, err_ffe_q);
  end

  always_comb begin
    ctx_wr          = carry[5].ctx;
    ctx_wr.upd_mode = desc[DescWr].eq_mode;
    ctx_wr.upd_dfe  = desc[DescWr].dfe_on;
    ctx_wr.upd_fine = desc[DescWr].fine;
    ctx_wr.upd_en   = !carry[5].frozen;
    if (desc[DescWr].eq_mode == EQ_LMS) begin
      ctx_wr.err_ffe = err_ffe_q;
      ctx_wr.dfe_new = dfe_lms_q;
    end
  end

  assign seg_eq.wr_valid   = live[TEqWr];
  assign seg_eq.wr_data    = ctx_wr;
  assign seg_coef.wr_valid = live[TCoefWr];
  assign seg_coef.wr_data  = coef_new;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Operands are merged and registered in the cycle before each lane cycle.
  // The DFE update and the low energy group take the read data as it
  // arrives, since the registered copies are a cycle too late for them.
  lane_res_t [    EqLanes-1:0] lane_res;
  lane_res_t [EnergyLanes-1:0] energy_squares;

  tqm_eq_lanes u_lanes (
      .clk            (clk),
      .upd_dfe_valid  (live[TUpdDfe-1]),
      .upd_ffe_valid  (live[TUpdFfe-1]),
      .energy_lo_valid(live[TEnergyLo-1]),
      .energy_hi_valid(live[TEnergyHi-1]),
      .flt_dfe_valid  (live[TFltDfe-1]),
      .flt_ffe_valid  (live[TFltFfe-1]),
      .err_rd         (ctx_in.err_ffe),
      .dline_old      (line_in.dline),
      .err_rd_q       (ctx_rd.err_ffe),
      .xline_old      (xline_rd),
      .energy_lo_odd  (desc[DescEnergyLo].seq_odd),
      .energy_hi_odd  (desc[DescEnergyHi].seq_odd),
      .energy_lo_coef (coef_in),
      .energy_hi_coef (coef_rd.dfe[DfeTaps-1:2*EnergyLanes]),
      .coef_new       (coef_new),
      .dline_new      (line_new.dline),
      .xline_new      (line_new.xline),
      .res            (lane_res)
  );

  assign energy_squares = lane_res[EqLanes-1:EnergyBase];

  // ---------------------------------------------------------------------------
  // Update, filter, tap energy and CMA
  // ---------------------------------------------------------------------------
  tqm_eq_update u_update (
      .clk           (clk),
      .step_dfe_valid(live[TStepDfe]),
      .step_ffe_valid(live[TStepFfe]),
      .diff_dfe_valid(live[TDiffDfe]),
      .diff_ffe_valid(live[TDiffFfe]),
      .coef_dfe_valid(live[TCoefDfe]),
      .coef_ffe_valid(live[TCoefFfe]),
      .grad          (lane_res),
      .apply_dfe     (apply_dfe),
      .apply_ffe     (apply_ffe),
      .limit_dfe     (limit_dfe),
      .dfe_limit     (desc[DescStep].dfe_limit),
      .shift_dfe     (shift_dfe_q),
      .shift_ffe     (shift_ffe_q),
      .coef_old      (coef_rd),
      .coef_new      (coef_new),
      .coef_sat      (coef_sat)
  );

  tqm_eq_filter u_filter (
      .clk           (clk),
      .tree_ffe_valid(live[TTreeFfe]),
      .fold_valid    (live[TFoldDfe]),
      .z_valid       (live[TZOut]),
      .prod          (lane_res),
      .dfe_on        (desc[DescFold].dfe_on),
      .z             (z)
  );

  tqm_eq_energy u_energy (
      .clk         (clk),
      .lo_sum_valid(live[TEnergyLo+6]),
      .total_valid (live[TEnergyHi+6]),
      .energy_valid(live[TEnergyHi+7]),
      .squares     (energy_squares),
      .energy      (energy)
  );

  tqm_eq_cma u_cma (
      .clk         (clk),
      .square_valid(live[TZOut+1]),
      .power_valid (live[TZOut+2]),
      .dev_valid   (live[TZOut+3]),
      .prod_valid  (live[TZOut+4]),
      .err_valid   (live[TZOut+5]),
      .cost_valid  (live[TZOut+6]),
      .z           (z),
      .qam         (desc[DescCma].qam),
      .cost_old    (carry[3].ctx.cost),
      .frozen      (carry[3].frozen),
      .err         (cma_err),
      .cost        (cma_cost)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign eqout.valid = live[TEqOut];
  assign eqout.ffe   = z;

  always_ff @(posedge clk) begin
    if (live[TMet-1]) begin
      met.cma_cost   <= cma_cost;
      met.tap_energy <= carry[4].ctx.energy_last;
      met.coef_sat   <= carry[4].coef_sat;
    end
  end

endmodule
