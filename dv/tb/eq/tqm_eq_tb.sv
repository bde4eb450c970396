// =============================================================================
// tqm_eq_tb.sv : equalizer unit testbench with reference model
// =============================================================================

module tqm_eq_tb;
  import tqm_pkg::*;
  import tqm_eq_pkg::*;

  localparam int NumSlots = 3000;
  localparam int Ring = 32;  // slot records, 4 cycles apart
  localparam int IssueProb = 85;  // percent of slot positions used

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tqm_slot_if slot ();
  tqm_seg_if #(.Width(EqCtxW)) seg_eq ();
  tqm_seg_if #(.Width(EqLineW)) seg_eq_line ();
  tqm_seg_if #(.Width(CoefRowW)) seg_coef ();
  tqm_pair_if scaled ();
  tqm_gate_if gate ();
  tqm_err_if err ();
  tqm_eqout_if eqout ();
  tqm_met_if met ();

  tqm_eq dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot.dst),
      .seg_eq     (seg_eq.unit),
      .seg_eq_line(seg_eq_line.unit),
      .seg_coef   (seg_coef.unit),
      .scaled     (scaled.dst),
      .gate       (gate.dst),
      .err        (err.dst),
      .eqout      (eqout.src),
      .met        (met.eq)
  );

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================
  function automatic longint rnd(longint x, int s);
    if (s == 0) return x;
    return (x + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat(longint x, int w);
    longint hi = (longint'(1) <<< (w - 1)) - 1;
    longint lo = -(longint'(1) <<< (w - 1));
    return x > hi ? hi : (x < lo ? lo : x);
  endfunction

  function automatic longint usat(longint x, int w);
    longint hi = (longint'(1) <<< w) - 1;
    return x > hi ? hi : (x < 0 ? 0 : x);
  endfunction

  function automatic longint asr(longint x, int s);
    return x >>> s;
  endfunction

  function automatic longint r2_of(int qam);
    case (qam)
      0: return 3460301;
      1: return 6868173;
      2: return 15204352;
      3: return 28861415;
      4: return 62180557;
      default: return 0;
    endcase
  endfunction

  // Largest point radius in DFE line units
  function automatic longint kq_of(int qam);
    case (qam)
      0: return 68;
      1: return 93;
      2: return 158;
      3: return 209;
      default: return 339;
    endcase
  endfunction

  function automatic longint limit(longint x, longint l);
    return x > l ? l : (x < -l ? -l : x);
  endfunction

  // ===========================================================================
  // Channel state of the reference, decoded
  // ===========================================================================
  typedef struct {
    longint xi[FfeTaps];
    longint xq[FfeTaps];
    longint ai[DfeTaps];
    longint aq[DfeTaps];
    longint new_i;
    longint new_q;
    longint ef_i;
    longint ef_q;
    int     upd_mode;
    bit     upd_en;
    bit     upd_dfe;
    bit     upd_fine;
    longint cost;
    longint energy_part;
    longint energy_last;
  } ref_ctx_t;

  typedef struct {
    longint ci[FfeTaps];
    longint cq[FfeTaps];
    longint bi[DfeTaps];
    longint bq[DfeTaps];
  } ref_row_t;

  ref_ctx_t    ref_ctx[NumCh];
  ref_row_t    ref_live[NumCh];
  ref_row_t    ref_saved[NumCh];
  logic [15:0] ref_seq[NumCh];

  // Packing into the segment layout of the chapter
  function automatic eq_line_t pack_line(ref_ctx_t r);
    eq_line_t p;
    for (int k = 0; k < FfeTaps; k++) begin
      p.xline[k].i = DataW'(r.xi[k]);
      p.xline[k].q = DataW'(r.xq[k]);
    end
    for (int k = 0; k < DfeTaps; k++) begin
      p.dline[k].i = 10'(r.ai[k]);
      p.dline[k].q = 10'(r.aq[k]);
    end
    return p;
  endfunction

  function automatic eq_ctx_t pack_ctx(ref_ctx_t r);
    eq_ctx_t p;
    p.dfe_new.i   = 10'(r.new_i);
    p.dfe_new.q   = 10'(r.new_q);
    p.err_ffe.i   = DataW'(r.ef_i);
    p.err_ffe.q   = DataW'(r.ef_q);
    p.upd_mode    = eq_mode_e'(r.upd_mode);
    p.upd_en      = r.upd_en;
    p.upd_dfe     = r.upd_dfe;
    p.upd_fine    = r.upd_fine;
    p.cost        = MetW'(r.cost);
    p.energy_part = MetW'(r.energy_part);
    p.energy_last = MetW'(r.energy_last);
    return p;
  endfunction

  function automatic coef_row_t pack_row(ref_row_t r);
    coef_row_t p;
    for (int k = 0; k < FfeTaps; k++) begin
      p.ffe[k].i = CoefW'(r.ci[k]);
      p.ffe[k].q = CoefW'(r.cq[k]);
    end
    for (int k = 0; k < DfeTaps; k++) begin
      p.dfe[k].i = CoefW'(r.bi[k]);
      p.dfe[k].q = CoefW'(r.bq[k]);
    end
    return p;
  endfunction

  // ===========================================================================
  // Random values
  // ===========================================================================
  function automatic longint rand_signed(int w);
    longint v = longint'($urandom_range(0, (1 << w) - 1));
    return v >= (longint'(1) <<< (w - 1)) ? v - (longint'(1) <<< w) : v;
  endfunction

  // Small, large or full-scale values, so that rounding and clamping occur
  function automatic longint rand_data();
    case ($urandom_range(
        0, 3
    ))
      0: return rand_signed(8);
      1, 2: return rand_signed(14);
      default: return rand_signed(16);
    endcase
  endfunction

  function automatic longint rand_coef();
    case ($urandom_range(
        0, 4
    ))
      0: return 0;
      1: return rand_signed(18);
      2: return rand_signed(22);
      3:
      return $urandom_range(
          0, 1
      ) ? (longint'(1) <<< 23) - 1 - $urandom_range(
          0, 255
      ) : -(longint'(1) <<< 23) + $urandom_range(
          0, 255
      );
      default: return rand_signed(24);
    endcase
  endfunction

  // DFE line entry, often at the 10-bit limits
  function automatic longint rand_entry();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, 1) ? 511 : -512;
      1: return rand_signed(6);
      default: return rand_signed(10);
    endcase
  endfunction

  function automatic ref_ctx_t rand_ctx();
    ref_ctx_t r;
    for (int k = 0; k < FfeTaps; k++) begin
      r.xi[k] = rand_data();
      r.xq[k] = rand_data();
    end
    for (int k = 0; k < DfeTaps; k++) begin
      r.ai[k] = rand_entry();
      r.aq[k] = rand_entry();
    end
    r.new_i       = rand_entry();
    r.new_q       = rand_entry();
    r.ef_i        = rand_data();
    r.ef_q        = rand_data();
    r.upd_mode    = $urandom_range(0, 3);
    r.upd_en      = $urandom_range(0, 3) != 0;
    r.upd_dfe     = $urandom_range(0, 1);
    r.upd_fine    = $urandom_range(0, 1);
    r.cost        = $urandom_range(0, 32768);
    r.energy_part = $urandom_range(0, 65535);
    r.energy_last = $urandom_range(0, 65535);
    return r;
  endfunction

  function automatic ref_row_t rand_row();
    ref_row_t r;
    for (int k = 0; k < FfeTaps; k++) begin
      r.ci[k] = rand_coef();
      r.cq[k] = rand_coef();
    end
    for (int k = 0; k < DfeTaps; k++) begin
      r.bi[k] = rand_coef();
      r.bq[k] = rand_coef();
    end
    return r;
  endfunction

  function automatic logic [4:0] rand_shift();
    return $urandom_range(0, 3) == 0 ? 5'($urandom_range(0, 6)) : 5'($urandom_range(7, 31));
  endfunction

  // ===========================================================================
  // Slot records
  // ===========================================================================
  typedef struct {
    bit          valid;
    longint      t0;
    int          ch;
    slot_t       desc;
    pair_t       pair;
    gate_t       gate;
    cplx_t       err_ffe;
    coef_row_t   exp_coef;
    eq_ctx_t     exp_ctx;
    eq_line_t    exp_line;
    cplx_t       exp_z;
    logic [15:0] exp_cost;
    logic [15:0] exp_energy;
    bit          exp_sat;
  } rec_t;

  rec_t ring[Ring];

  function automatic rec_t empty_rec();
    rec_t r;
    r.valid      = 0;
    r.t0         = 0;
    r.ch         = 0;
    r.desc       = '0;
    r.pair       = '0;
    r.gate       = '0;
    r.err_ffe    = '0;
    r.exp_coef   = '0;
    r.exp_ctx    = '0;
    r.exp_line   = '0;
    r.exp_z      = '0;
    r.exp_cost   = '0;
    r.exp_energy = '0;
    r.exp_sat    = 0;
    return r;
  endfunction

  // ===========================================================================
  // Reference model of one slot
  // ===========================================================================
  int n_sat;
  int n_sat_hi;
  int n_sat_lo;
  int n_init;
  int n_restore;
  int n_upd;
  int n_upd_cma;
  int n_limit;
  int n_kq;

  function automatic longint clamp_count(longint v, longint w, inout int hi, inout int lo);
    longint s = sat(v, w);
    if (v > s) hi++;
    if (v < s) lo++;
    return s;
  endfunction

  task automatic model_slot(inout rec_t r);
    ref_ctx_t st;
    ref_row_t row;
    ref_row_t nrow;
    ref_ctx_t nx;
    slot_t    s = r.desc;
    int       ch = r.ch;
    bit       apply_ffe;
    bit       apply_dfe;
    int       sh;
    int       shd;
    bit       any_sat = 0;
    longint   xi          [FfeTaps];
    longint   xq          [FfeTaps];
    longint   ai          [DfeTaps];
    longint   aq          [DfeTaps];
    longint   acc_i;
    longint   acc_q;
    longint   dfe_i;
    longint   dfe_q;
    longint   lim;
    longint   kq;
    longint   zi;
    longint   zq;
    longint   m;
    longint   energy;
    int       hi = 0;
    int       lo = 0;

    st  = ref_ctx[ch];
    row = s.restore ? ref_saved[ch] : ref_live[ch];
    if (s.init) begin
      st = '{default: 0};
      for (int k = 0; k < FfeTaps; k++) begin
        row.ci[k] = (k == int'(s.cfg.mode.main_tap)) ? (longint'(1) <<< 20) : 0;
        row.cq[k] = 0;
      end
      for (int k = 0; k < DfeTaps; k++) begin
        row.bi[k] = 0;
        row.bq[k] = 0;
      end
      n_init++;
    end else if (s.restore) begin
      n_restore++;
    end

    // Update from the previous symbol
    apply_ffe = !s.init && !s.restore && st.upd_en && (st.upd_mode == 1 || st.upd_mode == 2);
    apply_dfe = apply_ffe && st.upd_dfe;
    // the fine step of the stored symbol adds 1, held at 31
    sh = st.upd_mode == 2 ? int'(s.cfg.adapt.mu_ffe_shift) : int'(s.cfg.adapt.mu_cma_shift);
    shd = st.upd_mode == 2 ? int'(s.cfg.adapt.mu_dfe_shift) + 4 : int'(s.cfg.mode.dfe_cma_shift);
    if (st.upd_fine) begin
      sh  = sh + 1;
      shd = shd + 1;
    end
    sh   = sh > 31 ? 31 : sh;
    shd  = shd > 31 ? 31 : shd;
    lim  = longint'(s.cfg.mode.dfe_limit) <<< 12;
    nrow = row;
    if (apply_ffe) begin
      n_upd++;
      for (int k = 0; k < FfeTaps; k++) begin
        longint gi = st.ef_i * st.xi[k] + st.ef_q * st.xq[k];
        longint gq = st.ef_q * st.xi[k] - st.ef_i * st.xq[k];
        nrow.ci[k] = clamp_count(row.ci[k] - rnd(gi, sh), 24, hi, lo);
        nrow.cq[k] = clamp_count(row.cq[k] - rnd(gq, sh), 24, hi, lo);
      end
    end
    if (apply_dfe) begin
      if (st.upd_mode == 1) n_upd_cma++;
      for (int k = 0; k < DfeTaps; k++) begin
        longint gi = st.ef_i * st.ai[k] + st.ef_q * st.aq[k];
        longint gq = st.ef_q * st.ai[k] - st.ef_i * st.aq[k];
        nrow.bi[k] = clamp_count(row.bi[k] - rnd(gi, shd), 24, hi, lo);
        nrow.bq[k] = clamp_count(row.bq[k] - rnd(gq, shd), 24, hi, lo);
        // tap limit of blind adaptation, outside coef_sat
        if (st.upd_mode == 1) begin
          if (limit(nrow.bi[k], lim) != nrow.bi[k] || limit(nrow.bq[k], lim) != nrow.bq[k])
            n_limit++;
          nrow.bi[k] = limit(nrow.bi[k], lim);
          nrow.bq[k] = limit(nrow.bq[k], lim);
        end
      end
    end
    any_sat = (hi + lo) != 0;
    n_sat_hi += hi;
    n_sat_lo += lo;
    if (any_sat) n_sat++;

    // Lines
    xi[0] = longint'(r.pair.on.i);
    xq[0] = longint'(r.pair.on.q);
    xi[1] = longint'(r.pair.mid.i);
    xq[1] = longint'(r.pair.mid.q);
    for (int k = 2; k < FfeTaps; k++) begin
      xi[k] = st.xi[k-2];
      xq[k] = st.xq[k-2];
    end
    ai[0] = st.new_i;
    aq[0] = st.new_q;
    for (int k = 1; k < DfeTaps; k++) begin
      ai[k] = st.ai[k-1];
      aq[k] = st.aq[k-1];
    end

    // Filter, one exact sum of both filters
    acc_i = 0;
    acc_q = 0;
    for (int k = 0; k < FfeTaps; k++) begin
      longint fi = asr(nrow.ci[k], 8);
      longint fq = asr(nrow.cq[k], 8);
      acc_i += fi * xi[k] - fq * xq[k];
      acc_q += fi * xq[k] + fq * xi[k];
    end
    dfe_i = 0;
    dfe_q = 0;
    for (int k = 0; k < DfeTaps; k++) begin
      longint fi = asr(nrow.bi[k], 8);
      longint fq = asr(nrow.bq[k], 8);
      dfe_i += fi * ai[k] - fq * aq[k];
      dfe_q += fi * aq[k] + fq * ai[k];
    end
    if (s.mode.dfe_on) begin
      acc_i += 32 * dfe_i;
      acc_q += 32 * dfe_q;
    end
    zi = sat(rnd(acc_i, 12), 16);
    zq = sat(rnd(acc_q, 12), 16);
    r.exp_z.i = DataW'(zi);
    r.exp_z.q = DataW'(zq);

    // CMA error and cost
    m = sat(rnd(zi * zi + zq * zq - r2_of(int'(s.cfg.mode.qam)), 12), 16);
    nx = st;
    if (!r.gate.freeze) nx.cost = st.cost + asr((m < 0 ? -m : m) - st.cost, 4);

    // Tap energy of the row as read
    energy = 0;
    if (!s.seq[0]) begin
      for (int k = 0; k < FfeTaps; k++) begin
        energy += asr(row.ci[k], 8) ** 2 + asr(row.cq[k], 8) ** 2;
      end
      nx.energy_part = usat(rnd(energy, 12), 16);
    end else begin
      for (int k = 0; k < DfeTaps; k++) begin
        energy += asr(row.bi[k], 8) ** 2 + asr(row.bq[k], 8) ** 2;
      end
      nx.energy_last = usat(st.energy_part + usat(rnd(energy, 12), 16), 16);
    end

    // Stored fields for the next symbol
    nx.xi = xi;
    nx.xq = xq;
    nx.ai = ai;
    nx.aq = aq;
    kq = kq_of(int'(s.cfg.mode.qam));
    if (s.mode.eq_mode == EQ_LMS) begin
      nx.new_i = sat(rnd(zi - longint'(r.err_ffe.i), 5), 10);
      nx.new_q = sat(rnd(zq - longint'(r.err_ffe.q), 5), 10);
    end else begin
      nx.new_i = limit(sat(rnd(zi, 5), 10), kq);
      nx.new_q = limit(sat(rnd(zq, 5), 10), kq);
      if (nx.new_i != sat(rnd(zi, 5), 10) || nx.new_q != sat(rnd(zq, 5), 10)) n_kq++;
    end
    nx.ef_i = 0;
    nx.ef_q = 0;
    if (s.mode.eq_mode == EQ_LMS) begin
      nx.ef_i = longint'(r.err_ffe.i);
      nx.ef_q = longint'(r.err_ffe.q);
    end else if (s.mode.eq_mode == EQ_CMA) begin
      nx.ef_i = sat(rnd(zi * m, 13), 16);
      nx.ef_q = sat(rnd(zq * m, 13), 16);
    end
    nx.upd_mode = int'(s.mode.eq_mode);
    nx.upd_dfe  = s.mode.dfe_on;
    nx.upd_fine = s.mode.fine;
    nx.upd_en   = !r.gate.freeze;

    r.exp_coef   = pack_row(nrow);
    r.exp_ctx    = pack_ctx(nx);
    r.exp_line   = pack_line(nx);
    r.exp_cost   = MetW'(nx.cost);
    r.exp_energy = MetW'(nx.energy_last);
    r.exp_sat    = any_sat;

    ref_ctx[ch]  = nx;
    ref_live[ch] = nrow;
    if (s.save || s.init) ref_saved[ch] = nrow;
  endtask

  // ===========================================================================
  // Stand-in context store
  // ===========================================================================
  eq_ctx_t mem_eq[NumCh];
  eq_line_t mem_eq_line[NumCh];
  coef_row_t mem_live[NumCh];
  coef_row_t mem_saved[NumCh];

  // ===========================================================================
  // Slot generation
  // ===========================================================================
  longint last_issue[NumCh];

  function automatic slot_t rand_desc(int ch);
    slot_t s;
    s = '0;
    s.ch = ChW'(ch);
    s.init = $urandom_range(0, 39) == 0;
    s.restore = $urandom_range(0, 29) == 0;
    s.save = $urandom_range(0, 19) == 0;
    s.mode.eq_mode =
        eq_mode_e'($urandom_range(0, 9) == 0 ? $urandom_range(0, 3) : $urandom_range(1, 2));
    s.mode.dfe_on = $urandom_range(0, 2) != 0;
    s.mode.fine = $urandom_range(0, 1);
    s.cfg.mode.main_tap = 4'($urandom_range(0, 15));
    s.cfg.mode.qam = qam_e'($urandom_range(0, 4));
    s.cfg.adapt.mu_ffe_shift = rand_shift();
    s.cfg.adapt.mu_cma_shift = rand_shift();
    s.cfg.adapt.mu_dfe_shift = rand_shift();
    s.cfg.mode.dfe_cma_shift = rand_shift();
    s.cfg.mode.dfe_limit =
        8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 2) * 127 : $urandom_range(0, 255));
    if (s.init) ref_seq[ch] = '0;
    s.seq = ref_seq[ch];
    ref_seq[ch]++;
    return s;
  endfunction

  function automatic cplx_t rand_cplx();
    cplx_t v;
    v.i = DataW'(rand_data());
    v.q = DataW'(rand_data());
    return v;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  longint cyc;
  int     issued;
  int     errors;
  int     checked;

  function automatic int ring_index(longint t0);
    return int'((t0 / SlotCycles) % Ring);
  endfunction

  // Record of the slot at local cycle c in cycle t, or invalid
  function automatic bit slot_at(longint t, int c, output rec_t r);
    longint t0 = t - c;
    if (t0 < 0 || t0 % SlotCycles != 0) return 0;
    r = ring[ring_index(t0)];
    return r.valid && r.t0 == t0;
  endfunction

  task automatic fail(string what, longint t0, int ch);
    errors++;
    $error("%s mismatch, slot issued at %0d, channel %0d", what, t0, ch);
  endtask

  // Expected lane claims, from the issue times alone. A claim loads the lane
  // operands, so it comes a cycle ahead of its lane cycle.
  function automatic logic [5:0] exp_claims(longint t, int lane);
    rec_t       r;
    logic [5:0] c = '0;
    c[0] = slot_at(t + 1, TUpdDfe, r);
    c[1] = lane < 16 && slot_at(t + 1, TUpdFfe, r);
    c[2] = lane >= 16 && slot_at(t + 1, TEnergyLo, r);
    c[3] = lane >= 16 && lane < 20 && slot_at(t + 1, TEnergyHi, r) && r.desc.seq[0];
    c[4] = slot_at(t + 1, TFltDfe, r);
    c[5] = lane < 16 && slot_at(t + 1, TFltFfe, r);
    return c;
  endfunction

  task automatic check_cycle(longint t);
    rec_t r;

    for (int lane = 0; lane < EqLanes; lane++) begin
      logic [5:0] got = dut.u_lanes.claims[lane];
      if (!$onehot0(got) || got !== exp_claims(t, lane)) begin
        errors++;
        $error("lane %0d claims %b, expected %b in cycle %0d", lane, got, exp_claims(t, lane), t);
      end
    end

    if (slot_at(t, TCoefWr, r)) begin
      checked++;
      if (seg_coef.wr_valid !== 1'b1 || seg_coef.wr_data !== r.exp_coef)
        fail("COEF write", r.t0, r.ch);
      mem_live[r.ch] = seg_coef.wr_data;
    end else if (seg_coef.wr_valid !== 1'b0) begin
      fail("COEF write strobe", t, -1);
    end

    if (slot_at(t, TCoefSave, r) && (r.desc.save || r.desc.init)) begin
      mem_saved[r.ch] = mem_live[r.ch];
    end

    if (slot_at(t, TEqOut, r)) begin
      if (eqout.valid !== 1'b1) fail("eqout strobe", r.t0, r.ch);
      if (eqout.ffe !== r.exp_z) fail("z'", r.t0, r.ch);
    end else if (eqout.valid !== 1'b0) begin
      fail("eqout strobe", t, -1);
    end

    if (slot_at(t, TMet, r)) begin
      if (met.cma_cost !== r.exp_cost) fail("cma_cost", r.t0, r.ch);
      if (met.tap_energy !== r.exp_energy) fail("tap_energy", r.t0, r.ch);
      if (met.coef_sat !== r.exp_sat) fail("coef_sat", r.t0, r.ch);
    end

    if (slot_at(t, TEqLineWr, r)) begin
      if (seg_eq_line.wr_valid !== 1'b1 || seg_eq_line.wr_data !== r.exp_line)
        fail("EQ line write", r.t0, r.ch);
      mem_eq_line[r.ch] = seg_eq_line.wr_data;
    end else if (seg_eq_line.wr_valid !== 1'b0) begin
      fail("EQ line write strobe", t, -1);
    end

    if (slot_at(t, TEqWr, r)) begin
      if (seg_eq.wr_valid !== 1'b1 || seg_eq.wr_data !== r.exp_ctx) fail("EQ write", r.t0, r.ch);
      mem_eq[r.ch] = seg_eq.wr_data;
    end else if (seg_eq.wr_valid !== 1'b0) begin
      fail("EQ write strobe", t, -1);
    end
  endtask

  task automatic issue(longint t);
    int   pick[$];
    rec_t r;
    if (issued >= NumSlots || $urandom_range(0, 99) >= IssueProb) return;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (t - last_issue[ch] >= LWb) pick.push_back(ch);
    end
    if (pick.size() == 0) return;
    r             = empty_rec();
    r.valid       = 1;
    r.t0          = t;
    r.ch          = pick[$urandom_range(0, pick.size()-1)];
    r.desc        = rand_desc(r.ch);
    r.pair.on     = rand_cplx();
    r.pair.mid    = rand_cplx();
    r.gate        = gate_t'($urandom_range(0, 7));
    r.gate.freeze = $urandom_range(0, 3) == 0;
    r.err_ffe     = rand_cplx();
    model_slot(r);
    ring[ring_index(t)] = r;
    last_issue[r.ch] = t;
    issued++;
  endtask

  // Inputs of cycle t, all driven from the records
  task automatic drive(longint t);
    rec_t r;

    slot.valid           <= 1'b0;
    slot.slot            <= 'x;
    seg_eq.rd_valid      <= 1'b0;
    seg_eq.rd_data       <= 'x;
    seg_eq_line.rd_valid <= 1'b0;
    seg_eq_line.rd_data  <= 'x;
    seg_coef.rd_valid    <= 1'b0;
    seg_coef.rd_data     <= 'x;
    scaled.valid         <= 1'b0;
    scaled.pair          <= 'x;
    gate.valid           <= 1'b0;
    gate.gate            <= 'x;
    err.valid            <= 1'b0;
    err.ffe              <= 'x;

    if (slot_at(t, 0, r)) begin
      slot.valid <= 1'b1;
      slot.slot  <= r.desc;
    end
    if (slot_at(t, TEqRd + 1, r)) begin
      seg_eq.rd_valid <= 1'b1;
      seg_eq.rd_data  <= mem_eq[r.ch];
    end
    if (slot_at(t, TEqLineRd + 1, r)) begin
      seg_eq_line.rd_valid <= 1'b1;
      seg_eq_line.rd_data  <= mem_eq_line[r.ch];
    end
    if (slot_at(t, TCoefRd + 1, r)) begin
      seg_coef.rd_valid <= 1'b1;
      seg_coef.rd_data  <= r.desc.restore ? mem_saved[r.ch] : mem_live[r.ch];
    end
    if (slot_at(t, TGate, r)) begin
      gate.valid <= 1'b1;
      gate.gate  <= r.gate;
    end
    if (slot_at(t, TAgcOut, r)) begin
      scaled.valid <= 1'b1;
      scaled.pair  <= r.pair;
    end
    if (slot_at(t, TErr, r)) begin
      err.valid <= 1'b1;
      err.ffe   <= r.err_ffe;
    end
  endtask

  initial begin
    errors = 0;
    checked = 0;
    issued = 0;
    n_sat = 0;
    n_sat_hi = 0;
    n_sat_lo = 0;
    n_init = 0;
    n_restore = 0;
    n_upd = 0;
    n_upd_cma = 0;
    n_limit = 0;
    n_kq = 0;
    foreach (ring[k]) ring[k] = empty_rec();

    // Random start state of every channel, mirrored in the store
    for (int ch = 0; ch < NumCh; ch++) begin
      ref_ctx[ch]     = rand_ctx();
      ref_live[ch]    = rand_row();
      ref_saved[ch]   = rand_row();
      ref_seq[ch]     = 16'($urandom_range(0, 65535));
      mem_eq[ch]      = pack_ctx(ref_ctx[ch]);
      mem_eq_line[ch] = pack_line(ref_ctx[ch]);
      mem_live[ch]    = pack_row(ref_live[ch]);
      mem_saved[ch]   = pack_row(ref_saved[ch]);
      last_issue[ch]  = -longint'(LWb);
    end

    rst_n = 1'b0;
    cyc   = 0;
    drive(-1000);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A cycle ends at each rising edge: check it, then set up the next
    forever begin
      @(posedge clk);
      check_cycle(cyc);
      cyc++;
      if (cyc % SlotCycles == 0) issue(cyc);
      drive(cyc);
      if (issued >= NumSlots && !slot_in_flight(cyc)) break;
    end

    $display("slots %0d, COEF writes checked %0d, init %0d, restore %0d, updates %0d", issued,
             checked, n_init, n_restore, n_upd);
    $display("saturating slots %0d, clamps high %0d, low %0d", n_sat, n_sat_hi, n_sat_lo);
    $display("blind DFE updates %0d, tap limits %0d, line entries at K_q %0d", n_upd_cma, n_limit,
             n_kq);
    if (checked != issued) begin
      errors++;
      $error("%0d slots issued but %0d checked", issued, checked);
    end
    if (n_sat == 0 || n_sat_hi == 0 || n_sat_lo == 0 || n_init == 0 || n_restore == 0) begin
      errors++;
      $error("saturation, init or restore not reached");
    end
    if (n_upd_cma == 0 || n_limit == 0 || n_kq == 0) begin
      errors++;
      $error("blind DFE update, tap limit or line limit not reached");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  function automatic bit slot_in_flight(longint t);
    rec_t r;
    for (int c = 0; c <= TEqWr + 1; c++) begin
      if (slot_at(t, c, r)) return 1;
    end
    return 0;
  endfunction

endmodule
