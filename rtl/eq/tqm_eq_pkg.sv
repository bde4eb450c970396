// =============================================================================
// tqm_eq_pkg.sv : equalizer context layout and constants
// =============================================================================

package tqm_eq_pkg;

  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned FiltShift = 8;  // stored to filter coefficient
  localparam int unsigned LaneW = 2 * DataW + 1;  // complex product component
  localparam int unsigned TreeW = LaneW + 5;  // sum of 24 lane results
  localparam int unsigned StepW = CoefW + 3;  // clamped update step
  localparam int unsigned EnergyW = LaneW + 3;  // sum of 16 squares
  localparam int unsigned MetW = 16;
  localparam int unsigned EnergyLanes = 8;  // lanes 16 to 23
  localparam int unsigned EnergyBase = FfeTaps;

  localparam int unsigned ZShift = 12;
  localparam int unsigned DShift = 3;
  localparam int unsigned CmaMShift = 12;
  localparam int unsigned CmaEShift = 13;
  localparam int unsigned CostShift = 4;
  localparam int unsigned EnergyShift = 12;

  localparam logic signed [CoefW-1:0] CoefOne = CoefW'(1 << 20);
  localparam logic signed [CoefW-1:0] CoefMax = CoefW'(2 ** (CoefW - 1) - 1);
  localparam logic signed [CoefW-1:0] CoefMin = CoefW'(-(2 ** (CoefW - 1)));
  localparam logic signed [DataW-1:0] DataMax = DataW'(2 ** (DataW - 1) - 1);
  localparam logic signed [DataW-1:0] DataMin = DataW'(-(2 ** (DataW - 1)));

  // ---------------------------------------------------------------------------
  // Local cycles of a slot
  // ---------------------------------------------------------------------------
  localparam int unsigned TUpdDfe = TCoefRd + 1;  // 24, DFE update products
  localparam int unsigned TUpdFfe = TUpdDfe + 1;  // 25, FFE update products
  localparam int unsigned TEnergyLo = TUpdFfe;  // 25, energy group 0
  localparam int unsigned TEnergyHi = TUpdFfe + 2;  // 27, energy group 1
  localparam int unsigned TStepDfe = TUpdDfe + 2;  // 26
  localparam int unsigned TStepFfe = TUpdFfe + 2;  // 27
  localparam int unsigned TDiffDfe = TStepDfe + 1;  // 27
  localparam int unsigned TDiffFfe = TStepFfe + 1;  // 28
  localparam int unsigned TCoefDfe = TDiffDfe + 1;  // 28
  localparam int unsigned TCoefFfe = TDiffFfe + 1;  // 29
  localparam int unsigned TFltDfe = TAgcOut + 1;  // 30
  localparam int unsigned TFltFfe = TAgcOut + 2;  // 31
  localparam int unsigned TTreeDfe = TFltDfe + 2;  // 32
  localparam int unsigned TTreeFfe = TFltFfe + 2;  // 33
  localparam int unsigned TreeLevels = 5;
  localparam int unsigned TDOut = TTreeDfe + TreeLevels;  // 37, d rounded
  localparam int unsigned TZOut = TTreeFfe + TreeLevels;  // 38, z rounded
  localparam int unsigned LastLive = TEqWr;

  // ---------------------------------------------------------------------------
  // COEF segment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [CoefW-1:0] q;
    logic signed [CoefW-1:0] i;
  } coef_t;

  typedef struct packed {
    coef_t [DfeTaps-1:0] dfe;
    coef_t [FfeTaps-1:0] ffe;
  } coef_row_t;

  localparam int unsigned CoefRowW = $bits(coef_row_t);

  // ---------------------------------------------------------------------------
  // EQ segment, written after the errors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MetW-1:0] energy_last;
    logic [MetW-1:0] energy_part;
    logic [MetW-1:0] cost;
    cplx_t           err_dfe;
    cplx_t           err_ffe;
    logic            upd_fine;
    logic            upd_dfe;
    logic            upd_en;
    eq_mode_e        upd_mode;
    dec_t            dec_new;
  } eq_ctx_t;

  localparam int unsigned EqCtxW = $bits(eq_ctx_t);

  // ---------------------------------------------------------------------------
  // EQ line segment, written after the new samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dec_t [DfeTaps-1:0]  dline;
    cplx_t [FfeTaps-1:0] xline;
  } eq_line_t;

  localparam int unsigned EqLineW = $bits(eq_line_t);

  // ---------------------------------------------------------------------------
  // Slot fields carried through the pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       seq_odd;
    logic       init;
    logic       restore;
    eq_mode_e   eq_mode;
    logic       dfe_on;
    logic       fine;
    logic [3:0] main_tap;
    qam_e       qam;
    logic [4:0] mu_ffe;
    logic [4:0] mu_cma;
    logic [4:0] mu_dfe;
  } eq_desc_t;

  // Write-back record with the slot's own flags
  typedef struct packed {
    eq_ctx_t ctx;
    logic    frozen;
    logic    coef_sat;
  } eq_carry_t;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  typedef logic signed [LaneW-1:0] lane_w_t;

  typedef struct packed {
    lane_w_t q;
    lane_w_t i;
  } lane_res_t;

  // ---------------------------------------------------------------------------
  // CMA modulus R2 x 2^18
  // ---------------------------------------------------------------------------
  localparam int unsigned R2W = 26;

  function automatic logic [R2W-1:0] cma_r2(input qam_e qam);
    case (qam)
      QAM16:   return R2W'(3460301);
      QAM32:   return R2W'(6868173);
      QAM64:   return R2W'(15204352);
      QAM128:  return R2W'(28861415);
      QAM256:  return R2W'(62180557);
      default: return '0;
    endcase
  endfunction

  // Filter coefficient of a stored coefficient
  function automatic cplx_t filt_coef(input coef_t c);
    cplx_t f;
    f.i = DataW'(c.i >>> FiltShift);
    f.q = DataW'(c.q >>> FiltShift);
    return f;
  endfunction

  // Decision as a datapath-width operand
  function automatic cplx_t dec_operand(input dec_t a);
    cplx_t v;
    v.i = DataW'(a.i);
    v.q = DataW'(a.q);
    return v;
  endfunction

endpackage
