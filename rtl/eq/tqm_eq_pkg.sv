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
  localparam int unsigned DfeFold = 5;  // S_d enters the output sum at 32 S_d
  localparam int unsigned CmaMShift = 12;
  localparam int unsigned CmaEShift = 13;
  localparam int unsigned CostShift = 4;
  localparam int unsigned EnergyShift = 12;
  localparam int unsigned DLineW = 10;  // DFE line entry component, 32 LSB
  localparam int unsigned DLineShift = 5;
  localparam int unsigned DfeLimitShift = 12;
  localparam int unsigned LmsDfeShift = 4;  // line units per decision unit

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
  localparam int unsigned TFoldDfe = TTreeDfe + TreeLevels - 1;  // 36, S_d joins the FFE sum
  localparam int unsigned TZOut = TTreeFfe + TreeLevels;  // 38, z' rounded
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
  // DFE line entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [DLineW-1:0] q;
    logic signed [DLineW-1:0] i;
  } dline_t;

  // ---------------------------------------------------------------------------
  // EQ segment, written after the errors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MetW-1:0] energy_last;
    logic [MetW-1:0] energy_part;
    logic [MetW-1:0] cost;
    cplx_t           err_ffe;
    logic            upd_fine;
    logic            upd_dfe;
    logic            upd_en;
    eq_mode_e        upd_mode;
    dline_t          dfe_new;
  } eq_ctx_t;

  localparam int unsigned EqCtxW = $bits(eq_ctx_t);

  // ---------------------------------------------------------------------------
  // EQ line segment, written after the new samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dline_t [DfeTaps-1:0] dline;
    cplx_t [FfeTaps-1:0]  xline;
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
    logic [4:0] mu_dfe_cma;
    logic [7:0] dfe_limit;
  } eq_desc_t;

  // Write-back record with the slot's own flags and output
  typedef struct packed {
    eq_ctx_t ctx;
    cplx_t   z;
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

  // DFE line entry as a datapath-width operand
  function automatic cplx_t dline_operand(input dline_t a);
    cplx_t v;
    v.i = DataW'(a.i);
    v.q = DataW'(a.q);
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // DFE line entry of a symbol
  // ---------------------------------------------------------------------------
  // Largest point radius in line units, codes 5 to 7 as 256-QAM
  function automatic logic [DLineW-1:0] dline_limit(input qam_e qam);
    case (qam)
      QAM16:   return DLineW'(68);
      QAM32:   return DLineW'(93);
      QAM64:   return DLineW'(158);
      QAM128:  return DLineW'(209);
      default: return DLineW'(339);
    endcase
  endfunction

  localparam int unsigned DLineSumW = DataW + 2;

  typedef logic signed [DLineSumW-1:0] dline_sum_t;

  // sat(rnd(v, 5), 10)
  function automatic logic signed [DLineW-1:0] dline_round(input dline_sum_t value);
    dline_sum_t rounded;
    rounded = (value + DLineSumW'(2 ** (DLineShift - 1))) >>> DLineShift;
    if (rounded > DLineSumW'(2 ** (DLineW - 1) - 1)) return DLineW'(2 ** (DLineW - 1) - 1);
    if (rounded < -DLineSumW'(2 ** (DLineW - 1))) return DLineW'(-(2 ** (DLineW - 1)));
    return DLineW'(rounded);
  endfunction

  // Decision-directed entry, z' - e' rounded
  function automatic dline_t dline_lms(input cplx_t z, input cplx_t err);
    dline_t entry;
    entry.i = dline_round(DLineSumW'(z.i) - DLineSumW'(err.i));
    entry.q = dline_round(DLineSumW'(z.q) - DLineSumW'(err.q));
    return entry;
  endfunction

  // Blind entry, z' rounded and held within the constellation
  function automatic logic signed [DLineW-1:0] dline_clip(input logic signed [DLineW-1:0] value,
                                                          input logic [DLineW-1:0] limit);
    if (value > $signed(limit)) return $signed(limit);
    if (value < -$signed(limit)) return -$signed(limit);
    return value;
  endfunction

  function automatic dline_t dline_blind(input cplx_t z, input qam_e qam);
    dline_t entry;
    entry.i = dline_clip(dline_round(DLineSumW'(z.i)), dline_limit(qam));
    entry.q = dline_clip(dline_round(DLineSumW'(z.q)), dline_limit(qam));
    return entry;
  endfunction

endpackage
