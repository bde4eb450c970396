// =============================================================================
// tqm_sup_tb.sv : sequencer testbench against a reference state table
// =============================================================================

module tqm_sup_tb;

  import tqm_pkg::*;
  import tqm_sup_pkg::*;

  // ---------------------------------------------------------------------------
  // Run length and stimulus settings
  // ---------------------------------------------------------------------------
  localparam int Channels = 14;  // one slot every 4 cycles, 56 apart
  localparam int RunSlots = 800000;
  localparam int Ring = 64;
  localparam int MerPeriod = 32;  // symbols per MER window
  localparam int Hangover = 6;
  localparam int MaxLen = 40;

  // Reference thresholds, 16-QAM defaults
  localparam int LockMer = 3840;
  localparam int SaveMer = 4352;
  localparam int LossErr = 2584;

  // Divergence rule
  localparam int RefDivRun = 256;
  localparam int RefTapHigh = 16384;
  localparam int RefTapLow = 256;
  localparam int RefCostHigh = 16384;

  // Hand-over, step and WARM counts
  localparam int RefAcqSettle = 2048;
  localparam int RefAcqMargin = 768;  // 3 dB in Q8.8
  localparam int RefAcqFine = 2048;
  localparam int RefTrackFine = 3000;
  localparam int RefTrackFail = 3072;
  localparam int RefTrackFail256 = 4096;
  localparam int RefWarmHold = 512;
  localparam int RefSettle = 1536;
  localparam int RefWarmFail = 2560;
  localparam int RefDivMax = 511;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tqm_slot_if slot ();
  tqm_seg_if #(.Width(SupCtxW)) seg ();
  tqm_met_if met ();
  tqm_gate_if gate ();
  tqm_slc_if slc ();
  tqm_mode_if mode ();
  tqm_csr_if csr ();
  tqm_beat_if beat ();

  tqm_sup u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.dst),
      .seg  (seg.unit),
      .met  (met.sup),
      .gate (gate.dst),
      .slc  (slc.dst),
      .mode (mode.sup),
      .csr  (csr.sup),
      .beat (beat.src)
  );

  // ---------------------------------------------------------------------------
  // Goals that steer each channel through the state table
  // ---------------------------------------------------------------------------
  typedef enum int {
    GoalPass,     // leave towards the next state up
    GoalExpire,   // sweep dwell expiry in ACQUIRE
    GoalDiverge,
    GoalTimeout,
    GoalBand,     // lock window with the band-edge check failed
    GoalLoss,     // loss by error power
    GoalDrop      // loss by gate.loss
  } goal_e;

  // Counters of the reference, one set per channel
  typedef struct {
    int timer;
    int hold;
    int div;
    int frozen;
    bit band;
  } count_t;

  // Everything about one slot, fixed at its issue
  typedef struct {
    bit          live;
    int          ch;
    bit          init;
    sup_state_e  state;
    bit          first;
    // inputs
    gate_t       gate;
    slc_res_t    res;
    int          mer_db;
    bit          mer_new;
    int          err_short;
    bit          fd_lock;
    bit          expired;
    int          cma_cost;
    int          tap_energy;
    bit          phase_jump;
    bit          phase_dir;
    bit          phase_valid;
    bit          band_ok;       // check of this symbol, used by the next one
    longint      corr_i;
    longint      corr_q;
    bit          band_used;
    bit          coef_sat;
    logic [31:0] car_freq;
    logic [31:0] tim_freq;
    logic [15:0] power;
    bit          saved_valid;
    // expected results
    sup_state_e  next;
    count_t      count;
    bit          save;
    bit          restore;
    bit          next_first;
    bit          reseed;
    bit          ev_lock;
    bit          ev_lock_loss;
    bit          ev_warm;
    bit          ev_cold;
    bit          ev_diverge;
    bit          ev_impulse;
  } rec_t;

  rec_t                     recs       [    Ring];
  count_t                   counts     [Channels];
  goal_e                    goal       [Channels];
  int                       linger     [Channels];
  int                       seq        [Channels];
  int                       burst      [Channels];
  int                       timeouts   [Channels];
  qam_e                     qam        [Channels];
  bit                       ctx_valid  [Channels];
  sup_state_e               exp_state  [Channels];
  bit                       exp_freeze [Channels];
  bit                       exp_reseed [Channels];
  bit                       exp_save   [Channels];
  bit                       exp_restore[Channels];
  bit                       exp_first  [Channels];
  logic       [SupCtxW-1:0] store      [Channels];
  logic       [  NumCh-1:0] enable;
  logic       [  NumCh-1:0] saved;
  logic       [  NumCh-1:0] restart;

  longint                   turn_cos   [      33];
  longint                   turn_sin   [      33];

  longint                   cyc;
  int                       errors;
  int                       issued;
  int                       next_ch;
  int                       hits       [string];

  // ---------------------------------------------------------------------------
  // Reference, written from the state table of the specification
  // ---------------------------------------------------------------------------
  function automatic bit lms_state(sup_state_e s);
    return s == SUP_TRACK || s == SUP_LOCKED || s == SUP_WARM;
  endfunction

  function automatic void reference(ref rec_t r, input int track_timeout, input qam_e code,
                                    input bit en);
    count_t     c;
    count_t     n;
    bit         lock_window;
    bit         diverged;
    bit         freeze_end;
    bit         fd_needed;
    int         track_fail;
    sup_state_e s;

    c = r.init ? '{0, 0, 0, 0, 0} : counts[r.ch];
    s = r.state;
    n = '{0, 0, 0, 0, 0};
    lock_window = r.mer_new && r.mer_db >= LockMer;
    fd_needed = !(code inside {QAM32, QAM128});
    track_fail = (code == QAM256) ? RefTrackFail256 : RefTrackFail;
    r.next = s;
    r.save = 0;

    if (s == SUP_OFF) r.next = SUP_ACQUIRE;
    else if (s == SUP_COLD) r.next = SUP_ACQUIRE;
    else if (s == SUP_ACQUIRE) begin
      n.timer = r.gate.freeze ? c.timer : c.timer + 1;
      if ((r.fd_lock || !fd_needed) && n.timer >= RefAcqSettle &&
          r.mer_db >= LockMer - RefAcqMargin)
        r.next = SUP_TRACK;
      else if (r.expired) r.next = SUP_COLD;
    end else if (s == SUP_TRACK) begin
      n.timer = r.gate.freeze ? c.timer : c.timer + 1;
      if (lock_window) r.next = c.band ? SUP_LOCKED : SUP_COLD;
      else if (r.mer_new && n.timer >= track_fail) r.next = SUP_ACQUIRE;
      else if (track_timeout > 0 && n.timer >= 256 * track_timeout) r.next = SUP_COLD;
    end else if (s == SUP_LOCKED) begin
      if (r.err_short > LossErr || r.gate.loss) r.next = r.saved_valid ? SUP_WARM : SUP_COLD;
      else r.save = r.mer_new && r.mer_db >= SaveMer && !r.gate.freeze;
    end else if (s == SUP_WARM) begin
      n.timer = r.gate.freeze ? c.timer : c.timer + 1;
      if (lock_window && n.timer >= RefSettle) r.next = c.band ? SUP_LOCKED : SUP_COLD;
      else if (r.mer_new && n.timer >= RefWarmFail) r.next = SUP_COLD;
      else if (track_timeout > 0 && n.timer >= 256 * track_timeout) r.next = SUP_COLD;
    end

    // divergence run over the active states
    diverged = 0;
    if (s != SUP_OFF && s != SUP_COLD) begin
      if (r.tap_energy > RefTapHigh || r.tap_energy < RefTapLow || r.cma_cost > RefCostHigh)
        n.div = (c.div < RefDivMax) ? c.div + 1 : RefDivMax;
      if (n.div >= RefDivRun) begin
        diverged = 1;
        r.next   = SUP_COLD;
        r.save   = 0;
        n.div    = 0;
      end
    end

    // freeze hangover and longest freeze
    n.frozen = r.gate.freeze ? c.frozen + 1 : 0;
    freeze_end = r.gate.freeze && n.frozen >= MaxLen;
    r.ev_impulse = r.gate.impulse && c.hold == 0;
    if (freeze_end) begin
      n.hold   = 0;
      n.frozen = 0;
    end else if (r.gate.impulse) n.hold = Hangover;
    else n.hold = (c.hold > 0) ? c.hold - 1 : 0;
    r.reseed = freeze_end;

    if (!en) begin
      r.next = SUP_OFF;
      r.save = 0;
      n.div  = 0;
    end
    r.band_used = c.band;
    n.band = band_check(r.corr_i, r.corr_q, r.car_freq);
    r.band_ok = n.band;

    if (r.next != s) n.timer = 0;
    if (s == SUP_LOCKED || s == SUP_OFF || s == SUP_COLD) n.timer = 0;

    r.ev_lock      = r.next == SUP_LOCKED && s != SUP_LOCKED;
    r.ev_lock_loss = s == SUP_LOCKED && r.next != SUP_LOCKED && en;
    r.ev_warm      = r.next == SUP_WARM && s != SUP_WARM;
    r.ev_cold      = r.next == SUP_COLD && s != SUP_COLD;
    r.ev_diverge   = diverged && en;
    r.restore      = r.ev_warm;
    r.next_first   = r.ev_lock_loss;
    r.count        = n;
  endfunction

  // The timer is the count that the symbol reads from its context
  function automatic mode_t modes_of(sup_state_e s, int timer, bit freeze, bit reseed);
    mode_t m;
    bit    warm_hold;
    warm_hold = s == SUP_WARM && timer < RefWarmHold;
    m.state = s;
    m.freeze = freeze;
    m.reseed = reseed;
    m.eq_mode = (s == SUP_ACQUIRE) ? EQ_CMA : (lms_state(s) && !warm_hold) ? EQ_LMS : EQ_HOLD;
    m.dfe_on = s == SUP_ACQUIRE || lms_state(s);
    m.car_mode = (s == SUP_ACQUIRE || warm_hold) ? CAR_FD : lms_state(s) ? CAR_DD : CAR_HOLD;
    m.fine = (s == SUP_ACQUIRE) ? timer >= RefAcqFine :
             (s == SUP_TRACK) ? timer >= RefTrackFine :
             (s == SUP_LOCKED || s == SUP_WARM);
    return m;
  endfunction

  function automatic void count_hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of one symbol
  // ---------------------------------------------------------------------------
  function automatic goal_e pick_goal(sup_state_e s);
    int roll = $urandom_range(0, 99);
    case (s)
      SUP_ACQUIRE: return (roll < 85) ? GoalPass : (roll < 95) ? GoalExpire : GoalDiverge;
      SUP_TRACK: begin
        if (roll < 55) return GoalPass;
        if (roll < 78) return GoalBand;
        if (roll < 88) return GoalTimeout;
        return GoalDiverge;
      end
      SUP_WARM: begin
        if (roll < 40) return GoalPass;
        if (roll < 75) return GoalBand;
        if (roll < 80) return GoalTimeout;
        return GoalDiverge;
      end
      SUP_LOCKED: begin
        if (roll < 45) return GoalLoss;
        if (roll < 85) return GoalDrop;
        return GoalDiverge;
      end
      default: return GoalPass;
    endcase
  endfunction

  // k = pi I1 rounded to 1/64 turn, -16 to 16
  function automatic int turn_of(logic [31:0] car_freq);
    return int'((longint'($signed(car_freq)) + (longint'(1) << 26)) >>> 27);
  endfunction

  // Q turned back by pi I1
  function automatic void band_turn(longint corr_i, longint corr_q, logic [31:0] car_freq,
                                    output longint vi, output longint vq);
    int k;
    k  = turn_of(car_freq) + 16;
    vi = corr_i * turn_cos[k] + corr_q * turn_sin[k];
    vq = corr_q * turn_cos[k] - corr_i * turn_sin[k];
  endfunction

  // The turned Q lies within 22.5 degrees of the positive real axis
  function automatic bit band_check(longint corr_i, longint corr_q, logic [31:0] car_freq);
    longint vi, vq;
    band_turn(corr_i, corr_q, car_freq, vi, vq);
    return 256 * ((vq < 0) ? -vq : vq) <= 106 * vi;
  endfunction

  function automatic longint corr_full();
    return longint'($signed($urandom));
  endfunction

  // Fine frequencies as a channel shows them (|f| below 1/8), anywhere, on
  // both sides of a rounding boundary of k and near half a turn
  function automatic logic [31:0] freq_draw();
    int unsigned roll = $urandom_range(0, 99);
    if (roll < 45) return 32'($signed($urandom_range(0, 1 << 30)) - (1 << 29));
    if (roll < 65) return $urandom;
    if (roll < 88)
      return 32'($urandom_range(0, 31) << 27) - 32'(1 << 26) - 32'($urandom_range(0, 1));
    if (roll < 94) return 32'h7FFF_FFFF - 32'($urandom_range(0, 1) * $urandom_range(0, 1 << 26));
    return 32'h8000_0000 + 32'($urandom_range(0, 1) * $urandom_range(0, 1 << 26));
  endfunction

  // Correlations anywhere in range, small, at the ends of the range, zero,
  // on the imaginary axis once turned, and exactly on or next to one of the
  // two 22.5-degree lines, where 256 |Vq| = 106 Vi
  function automatic void corr_draw(ref rec_t r);
    int     k;
    int     roll;
    longint t;
    longint unit_c;
    longint unit_s;
    k      = turn_of(r.car_freq) + 16;
    unit_c = turn_cos[k];
    unit_s = turn_sin[k];
    roll   = $urandom_range(0, 99);
    t      = longint'($urandom_range(0, 46000)) - 23000;
    if (roll < 30) begin
      r.corr_i = corr_full();
      r.corr_q = corr_full();
    end else if (roll < 45) begin
      r.corr_i = longint'($urandom_range(0, 2046)) - 1023;
      r.corr_q = longint'($urandom_range(0, 2046)) - 1023;
    end else if (roll < 52) begin
      r.corr_i = $urandom_range(0, 1) ? -(longint'(1) << 31) : (longint'(1) << 31) - 1;
      r.corr_q = $urandom_range(0, 1) ? -(longint'(1) << 31) : (longint'(1) << 31) - 1;
    end else if (roll < 56) begin
      r.corr_i = 0;
      r.corr_q = 0;
    end else if (roll < 62) begin
      r.corr_i = -unit_s * t;
      r.corr_q = unit_c * t;
    end else if (roll < 74) begin
      r.corr_i = (256 * unit_c - 106 * unit_s) * t;
      r.corr_q = (106 * unit_c + 256 * unit_s) * t;
    end else if (roll < 86) begin
      r.corr_i = (256 * unit_c + 106 * unit_s) * t;
      r.corr_q = (256 * unit_s - 106 * unit_c) * t;
    end else begin
      if (roll < 93) begin
        r.corr_i = (256 * unit_c - 106 * unit_s) * t;
        r.corr_q = (106 * unit_c + 256 * unit_s) * t;
      end else begin
        r.corr_i = (256 * unit_c + 106 * unit_s) * t;
        r.corr_q = (256 * unit_s - 106 * unit_c) * t;
      end
      r.corr_i += longint'($urandom_range(0, 2)) - 1;
      r.corr_q += longint'($urandom_range(0, 2)) - 1;
    end
  endfunction

  function automatic void band_count(rec_t r);
    longint vi, vq, below, margin;
    int k;
    k = turn_of(r.car_freq);
    band_turn(r.corr_i, r.corr_q, r.car_freq, vi, vq);
    margin = 106 * vi - 256 * ((vq < 0) ? -vq : vq);
    below  = (longint'($signed(r.car_freq)) + (longint'(1) << 26)) & ((longint'(1) << 27) - 1);
    count_hit($sformatf("band with k = %0d", k));
    if (below == 0) count_hit($sformatf("band with I1 on boundary %0d", k));
    if (below == (longint'(1) << 27) - 1)
      count_hit($sformatf("band with I1 one below boundary %0d", k + 1));
    if (r.car_freq == 32'h7FFF_FFFF) count_hit("band with I1 at the top");
    if (r.car_freq == 32'h8000_0000) count_hit("band with I1 at the bottom");
    if (r.corr_i == 0 && r.corr_q == 0) count_hit("band of a zero correlation");
    else if (vi < 0) count_hit("band with Vi < 0");
    else if (vi == 0) count_hit("band with Vi = 0");
    else if (margin == 0 && vq > 0) count_hit("band with 256 Vq = 106 Vi");
    else if (margin == 0 && vq < 0) count_hit("band with -256 Vq = 106 Vi");
    else if (margin > 0 && margin <= 1 << 17) count_hit("band just inside the window");
    else if (margin < 0 && margin >= -(1 << 17)) count_hit("band just outside the window");
    if ((r.corr_i == -(longint'(1) << 31) || r.corr_i == (longint'(1) << 31) - 1) &&
        (r.corr_q == -(longint'(1) << 31) || r.corr_q == (longint'(1) << 31) - 1))
      count_hit("band of a correlation at full scale");
  endfunction

  function automatic void band_draw(ref rec_t r, input bit want);
    for (int k = 0; k < 1000; k++) begin
      r.car_freq = freq_draw();
      corr_draw(r);
      if (band_check(r.corr_i, r.corr_q, r.car_freq) == want) begin
        band_count(r);
        return;
      end
    end
    errors++;
    $error("no band-edge inputs found for check %b", want);
  endfunction

  function automatic void stimulus(ref rec_t r, input bit reseed, input bit freeze);
    int    ch = r.ch;
    goal_e g  = goal[ch];
    bit    late;

    late         = linger[ch] <= 0;
    r.mer_new    = (seq[ch] % MerPeriod) == MerPeriod - 1;
    r.mer_db     = LockMer - 1 - $urandom_range(0, 400);
    r.err_short  = $urandom_range(0, 4000);
    r.fd_lock    = $urandom_range(0, 1);
    r.expired    = $urandom_range(0, 99) == 0;
    r.tap_energy = 3300 + $urandom_range(0, 2800);
    r.cma_cost   = $urandom_range(0, 6000);
    r.band_ok    = 1;
    r.gate.loss  = 0;

    case (r.state)
      // Before its goal a channel misses one of the three hand-over terms,
      // after it the MER window and the detector lock lie on both sides.
      SUP_ACQUIRE: begin
        r.expired = 1'b0;
        r.mer_db  = LockMer - RefAcqMargin - 1 - $urandom_range(0, 400);
        if ($urandom_range(0, 1) == 0) begin
          r.fd_lock = 1'b0;
          r.mer_db  = LockMer - RefAcqMargin + $urandom_range(0, 2000);
        end
        if (late && g == GoalPass) begin
          r.fd_lock = $urandom_range(0, 3) != 0;
          r.mer_db  = LockMer - RefAcqMargin - 1 + $urandom_range(0, 3) * $urandom_range(0, 600);
          r.expired = counts[ch].timer + 1 >= RefAcqSettle && $urandom_range(0, 7) == 0;
        end
        if (late && g == GoalExpire) r.expired = $urandom_range(0, 3) != 0;
      end
      SUP_TRACK, SUP_WARM: begin
        if (late && (g == GoalPass || g == GoalBand)) r.mer_db = LockMer + $urandom_range(0, 2000);
        if (g == GoalBand) r.band_ok = 0;
        else r.band_ok = r.state == SUP_WARM || $urandom_range(0, 3) != 0;
        band_draw(r, r.band_ok);
        // windows on both sides of the settling count
        if (r.state == SUP_WARM && counts[ch].timer inside {RefSettle - 2, RefSettle - 1} &&
            $urandom_range(
                0, 1
            ) == 0)
          r.mer_new = 1;
      end
      SUP_LOCKED: begin
        r.mer_db    = (seq[ch] % 3 == 0) ? SaveMer - 1 : SaveMer + $urandom_range(0, 2000);
        r.err_short = $urandom_range(0, LossErr);
        if (late && g == GoalLoss) r.err_short = LossErr + 1 + $urandom_range(0, 3000);
        if (late && g == GoalDrop) r.gate.loss = 1;
      end
      default: ;
    endcase

    // divergence by one of the three limits, with an occasional break
    if (g == GoalDiverge && $urandom_range(0, 499) != 0) begin
      case ($urandom_range(
          0, 2
      ))
        0: r.tap_energy = RefTapHigh + 1 + $urandom_range(0, 40000);
        1: r.tap_energy = $urandom_range(0, RefTapLow - 1);
        default: r.cma_cost = RefCostHigh + 1 + $urandom_range(0, 40000);
      endcase
    end
    if (g != GoalDiverge && $urandom_range(0, 99) == 0) r.cma_cost = 16385 + $urandom_range(0, 9);

    // impulses as the gain control raises them
    if (burst[ch] == 0) begin
      if ($urandom_range(0, 399) == 0) burst[ch] = $urandom_range(1, 8);
      else if ($urandom_range(0, 2999) == 0) burst[ch] = MaxLen + $urandom_range(5, 60);
    end
    if (reseed) burst[ch] = 0;
    r.gate.impulse = burst[ch] > 0;
    r.gate.freeze  = freeze || r.gate.impulse;
    if (burst[ch] > 0) burst[ch]--;

    r.phase_jump = $urandom_range(0, 199) == 0;
    r.phase_dir = r.phase_jump && $urandom_range(0, 1);
    r.phase_valid = r.phase_jump && $urandom_range(0, 1);
    r.coef_sat = $urandom_range(0, 99) == 0;
    if (!(r.state inside {SUP_TRACK, SUP_WARM})) band_draw(r, 1'($urandom_range(0, 1)));
    r.tim_freq = $urandom;
    r.power    = 16'($urandom);
    r.res      = slc_res_t'({$urandom, $urandom});
  endfunction

  // ---------------------------------------------------------------------------
  // Issue of one slot
  // ---------------------------------------------------------------------------
  function automatic rec_t issue(int ch);
    rec_t  r;
    mode_t m;
    bit    en;
    int    long_odds;

    r.live  = 1;
    r.ch    = ch;

    // the descriptor comes from the mode flops, as the context store builds it
    m       = mode.mode[ch];
    r.state = m.state;
    r.first = mode.first[ch];
    r.init  = !ctx_valid[ch] || m.state == SUP_COLD;
    if (m !== modes_of(
            exp_state[ch], counts[ch].timer, exp_freeze[ch], exp_reseed[ch]
        ) || mode.save[ch] !== exp_save[ch] || mode.restore[ch] !== exp_restore[ch] ||
            r.first !== exp_first[ch]) begin
      errors++;
      $error(
          "ch %0d: modes %p save %b restore %b first %b, expected %s freeze %b reseed %b save %b restore %b first %b",
          ch, m, mode.save[ch], mode.restore[ch], r.first, exp_state[ch].name(), exp_freeze[ch],
          exp_reseed[ch], exp_save[ch], exp_restore[ch], exp_first[ch]);
    end

    // the saved flag follows this slot's save or init
    if (mode.save[ch]) saved[ch] = 1;
    else if (r.init) saved[ch] = 0;
    r.saved_valid = saved[ch];
    ctx_valid[ch] = 1;

    stimulus(r, m.reseed, m.freeze);

    // A channel disabled in flight leaves to OFF at its write. It is rare in
    // the states that need thousands of symbols to leave.
    en = $urandom_range(0, (m.state inside {SUP_ACQUIRE, SUP_TRACK, SUP_WARM}) ? 39999 : 999) != 0;
    if (!en) enable[ch] = 1'b0;

    reference(r, timeouts[ch], qam[ch], en);
    counts[ch] = r.count;

    exp_state[ch]   = r.next;
    exp_freeze[ch]  = r.count.hold > 0;
    exp_reseed[ch]  = r.reseed;
    exp_save[ch]    = r.save;
    exp_restore[ch] = r.restore;
    exp_first[ch]   = r.next_first;

    if (r.next != r.state) begin
      linger[ch] = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(20, 400);
      // Long stays reach the fine step in ACQUIRE and TRACK and the failed
      // windows of TRACK and WARM. They are twice as frequent in TRACK at
      // 256-QAM, where only a channel without a timeout reaches the failed
      // window.
      goal[ch]   = pick_goal(r.next);
      long_odds  = (r.next == SUP_TRACK && qam[ch] == QAM256) ? 1 : 3;
      if (r.next inside {SUP_ACQUIRE, SUP_TRACK} && $urandom_range(0, long_odds) == 0) begin
        linger[ch] = $urandom_range(3900, 4700);
      end
      if (r.next == SUP_WARM && $urandom_range(0, 2) == 0) begin
        linger[ch] = $urandom_range(2600, 3200);
        goal[ch]   = GoalPass;
      end
    end else if (--linger[ch] < -400) begin
      // a goal that cannot be reached under this channel's timeout
      linger[ch] = $urandom_range(0, 700);
      goal[ch]   = pick_goal(r.next);
    end
    seq[ch]++;

    count_hit($sformatf("%s to %s", r.state.name(), r.next.name()));
    if (r.ev_diverge) count_hit($sformatf("diverge in %s", r.state.name()));
    if (r.state == SUP_ACQUIRE && r.next == SUP_TRACK && r.expired)
      count_hit("hand-over ahead of expiry");
    if (r.state == SUP_ACQUIRE && r.next == SUP_COLD && !r.ev_diverge) count_hit("dwell expiry");
    if (r.state == SUP_ACQUIRE && r.next == SUP_TRACK && !r.fd_lock)
      count_hit("hand-over without detector lock");
    if (r.state == SUP_TRACK && r.next == SUP_ACQUIRE && !r.ev_diverge) begin
      if (qam[ch] == QAM256) count_hit("failed window in TRACK at 256");
      else count_hit("failed window in TRACK at other");
    end
    if (r.state == SUP_WARM && r.next == SUP_COLD && !r.ev_diverge && r.mer_new &&
        r.mer_db < LockMer)
      count_hit("failed window in WARM");
    if (r.state == SUP_TRACK && r.next == SUP_COLD && !r.ev_diverge &&
        !(r.mer_new && r.mer_db >= LockMer) && 256 * timeouts[ch] > RefTrackFine)
      count_hit("TRACK timeout after the fine step");
    if (m.state == SUP_ACQUIRE && m.fine) count_hit("fine CMA step");
    if (m.state == SUP_ACQUIRE && m.dfe_on) count_hit("DFE in ACQUIRE");
    if (m.state == SUP_TRACK && m.fine) count_hit("fine LMS step in TRACK");
    if (m.state == SUP_WARM && m.eq_mode == EQ_HOLD) count_hit("WARM on held coefficients");
    if (m.state == SUP_WARM && m.eq_mode == EQ_LMS) count_hit("WARM on LMS");
    if (r.state inside {SUP_TRACK, SUP_WARM} && r.next == SUP_COLD && !r.ev_diverge && r.mer_new &&
        r.mer_db >= LockMer && !r.band_used)
      count_hit($sformatf("band reject in %s", r.state.name()));
    if (r.reseed) count_hit("longest freeze");
    if (r.save) count_hit("save");
    if (r.ev_impulse) count_hit("impulse");
    if (r.gate.freeze && r.state == SUP_LOCKED) count_hit("freeze in SUP_LOCKED");
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at the sequencer outputs
  // ---------------------------------------------------------------------------
  task automatic check_write(rec_t r);
    sup_ctx_t got;
    got = sup_ctx_t'(seg.wr_data);
    if (csr.st_ch !== ChW'(r.ch) || csr.st_state !== r.next ||
        csr.st_saved_valid !== r.saved_valid || csr.st_mer !== 16'(r.mer_db) ||
        csr.st_car_freq !== r.car_freq || csr.st_tim_freq !== r.tim_freq ||
        csr.st_power !== r.power || csr.st_coef_sat !== r.coef_sat) begin
      errors++;
      $error("ch %0d: status %s, expected %s", r.ch, csr.st_state.name(), r.next.name());
    end
    if ({csr.ev_lock, csr.ev_lock_loss, csr.ev_warm, csr.ev_cold, csr.ev_diverge,
         csr.ev_impulse, csr.ev_phase_jump, csr.ev_phase_dir, csr.ev_phase_valid} !==
        {r.ev_lock, r.ev_lock_loss, r.ev_warm, r.ev_cold, r.ev_diverge, r.ev_impulse,
         r.phase_jump, r.phase_dir, r.phase_valid}) begin
      errors++;
      $error(
          "ch %0d %s to %s: events lock %b loss %b warm %b cold %b diverge %b impulse %b jump %b, expected %b %b %b %b %b %b %b",
          r.ch, r.state.name(), r.next.name(), csr.ev_lock, csr.ev_lock_loss, csr.ev_warm,
          csr.ev_cold, csr.ev_diverge, csr.ev_impulse, csr.ev_phase_jump, r.ev_lock,
          r.ev_lock_loss, r.ev_warm, r.ev_cold, r.ev_diverge, r.ev_impulse, r.phase_jump);
    end
    if (got.timer !== TimerW'(r.count.timer) ||
        got.hold !== HoldW'(r.count.hold) || got.div !== DivW'(r.count.div) ||
        got.frozen !== FrozenW'(r.count.frozen) || got.band !== r.count.band) begin
      errors++;
      $error("ch %0d %s: context %p, expected timer %0d hold %0d div %0d frozen %0d band %b", r.ch,
             r.state.name(), got, r.count.timer, r.count.hold, r.count.div, r.count.frozen,
             r.count.band);
    end
  endtask

  task automatic check_beat(rec_t r);
    beat_t exp;
    exp = '{
        rsvd: '0,
        flags: '{
            first: r.first,
            phase_jump: r.phase_jump,
            erasure: r.gate.freeze,
            drop: 1'b0,
            locked: r.state == SUP_LOCKED
        },
        ch: ChW'(r.ch),
        level_q: r.res.level_q,
        level_i: r.res.level_i,
        soft_q: r.res.soft_q,
        soft_i: r.res.soft_i
    };
    if (beat.beat !== exp) begin
      errors++;
      $error("ch %0d: beat %h, expected %h", r.ch, beat.beat, exp);
    end
  endtask

  function automatic rec_t rec_at(longint at);
    rec_t r;
    if (at < 0) begin
      r.live = 0;
      return r;
    end
    return recs[at%Ring];
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      rec_t   r;
      longint now;

      // outputs of the cycle that ends here
      r = rec_at(cyc - TOut);
      if (beat.valid !== r.live) begin
        errors++;
        $error("beat.valid %b at cycle %0d", beat.valid, cyc);
      end
      if (r.live) check_beat(r);

      r = rec_at(cyc - TSupWr);
      if (csr.st_valid !== r.live || seg.wr_valid !== r.live) begin
        errors++;
        $error("st_valid %b wr_valid %b at cycle %0d", csr.st_valid, seg.wr_valid, cyc);
      end
      if (r.live) begin
        check_write(r);
        store[r.ch] = seg.wr_data;
      end else if ({csr.st_ch, csr.st_state, csr.st_saved_valid, csr.st_mer, csr.st_car_freq,
                    csr.st_tim_freq, csr.st_power, csr.st_coef_sat, csr.ev_lock,
                    csr.ev_lock_loss, csr.ev_warm, csr.ev_cold, csr.ev_diverge,
                    csr.ev_impulse, csr.ev_phase_jump, csr.ev_phase_dir,
                    csr.ev_phase_valid} !== '0) begin
        errors++;
        $error("status or event not 0 without a slot at cycle %0d", cyc);
      end

      // inputs of the next cycle
      now = cyc + 1;
      recs[now%Ring].live = 0;
      restart <= '0;
      if (now % SlotCycles == 0 && issued < RunSlots && $urandom_range(0, 7) != 0) begin
        int ch;
        ch      = next_ch;
        next_ch = (next_ch + 1) % Channels;
        if (!enable[ch]) begin
          if ($urandom_range(0, 3) == 0) enable[ch] = 1'b1;
        end else if ($urandom_range(0, 29999) == 0) begin
          // restart while out of flight, the next slot carries init
          restart[ch] <= 1'b1;
          ctx_valid[ch]   = 0;
          saved[ch]       = 0;
          counts[ch]      = '{0, 0, 0, 0, 0};
          exp_state[ch]   = SUP_ACQUIRE;
          exp_freeze[ch]  = 0;
          exp_reseed[ch]  = 0;
          exp_save[ch]    = 0;
          exp_restore[ch] = 0;
          exp_first[ch]   = 0;
          goal[ch]        = pick_goal(SUP_ACQUIRE);
          count_hit("restart");
        end else begin
          recs[now%Ring] = issue(ch);
          issued++;
        end
      end

      r = rec_at(now);
      slot.valid <= r.live;
      slot.slot  <= '0;
      if (r.live) begin
        slot_t d;
        d = '0;
        d.ch = ChW'(r.ch);
        d.seq = SeqW'(seq[r.ch]);
        d.init = r.init;
        d.first = r.first;
        d.save = mode.save[r.ch];
        d.restore = mode.restore[r.ch];
        d.mode = mode.mode[r.ch];
        d.cfg.lock = '{
            loss_err: 16'(LossErr),
            acq_err: 16'($urandom),
            save_mer: 16'(SaveMer),
            lock_mer: 16'(LockMer),
            track_timeout: 16'(timeouts[r.ch])
        };
        d.cfg.freeze.hangover = 8'(Hangover);
        d.cfg.freeze.max_len = 12'(MaxLen);
        d.cfg.freeze.imp_shift = 4'd3;
        d.cfg.mode.qam = qam[r.ch];
        slot.slot <= d;
      end

      r = rec_at(now - TGate);
      gate.valid <= r.live;
      gate.gate  <= r.live ? r.gate : gate_t'('x);

      r = rec_at(now - (TSupRd + 1));
      seg.rd_valid <= r.live;
      seg.rd_data  <= r.live ? store[r.ch] : 'x;

      r = rec_at(now - TSlc);
      slc.valid <= r.live;
      slc.res   <= r.live ? r.res : slc_res_t'('x);

      r = rec_at(now - TMet);
      met.valid           <= r.live;
      met.mer_db          <= 16'(r.mer_db);
      met.mer_new         <= r.mer_new;
      met.err_short       <= 16'(r.err_short);
      met.cma_cost        <= 16'(r.cma_cost);
      met.tap_energy      <= 16'(r.tap_energy);
      met.coef_sat        <= r.coef_sat;
      met.fd_lock         <= r.fd_lock;
      met.sweep_expired   <= r.expired;
      met.phase_jump      <= r.phase_jump;
      met.phase_dir       <= r.phase_dir;
      met.phase_dir_valid <= r.phase_valid;
      met.car_freq        <= r.car_freq;
      met.tim_freq        <= r.tim_freq;
      met.power           <= r.power;
      met.band_corr       <= '{q: CorrW'(r.corr_q), i: CorrW'(r.corr_i)};

      cyc                 <= now;
    end
  end

  assign mode.restart     = restart;
  assign mode.saved_valid = saved;
  assign csr.enable       = enable;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string required[$] = '{
      "SUP_OFF to SUP_ACQUIRE",
      "SUP_ACQUIRE to SUP_TRACK",
      "SUP_ACQUIRE to SUP_COLD",
      "SUP_TRACK to SUP_LOCKED",
      "SUP_TRACK to SUP_COLD",
      "SUP_LOCKED to SUP_WARM",
      "SUP_LOCKED to SUP_COLD",
      "SUP_WARM to SUP_LOCKED",
      "SUP_WARM to SUP_COLD",
      "SUP_COLD to SUP_ACQUIRE",
      "SUP_ACQUIRE to SUP_OFF",
      "SUP_LOCKED to SUP_OFF",
      "diverge in SUP_ACQUIRE",
      "diverge in SUP_TRACK",
      "diverge in SUP_LOCKED",
      "diverge in SUP_WARM",
      "band reject in SUP_TRACK",
      "band reject in SUP_WARM",
      "longest freeze",
      "save",
      "impulse",
      "freeze in SUP_LOCKED",
      "restart",
      "hand-over ahead of expiry",
      "dwell expiry",
      "fine CMA step",
      "DFE in ACQUIRE",
      "fine LMS step in TRACK",
      "WARM on held coefficients",
      "WARM on LMS",
      "SUP_TRACK to SUP_ACQUIRE",
      "hand-over without detector lock",
      "failed window in TRACK at 256",
      "failed window in TRACK at other",
      "failed window in WARM",
      "TRACK timeout after the fine step",
      "band with 256 Vq = 106 Vi",
      "band with -256 Vq = 106 Vi",
      "band just inside the window",
      "band just outside the window",
      "band with Vi < 0",
      "band with Vi = 0",
      "band of a zero correlation",
      "band of a correlation at full scale",
      "band with I1 at the top",
      "band with I1 at the bottom"
  };

  initial begin
    // C and S of each k, round(256 cos(2 pi k / 64)) and the sine, with
    // every k and both sides of every rounding boundary of k required
    for (int k = -16; k <= 16; k++) begin
      turn_cos[k+16] = longint'($floor(256.0 * $cos(6.283185307179586 * k / 64.0) + 0.5));
      turn_sin[k+16] = longint'($floor(256.0 * $sin(6.283185307179586 * k / 64.0) + 0.5));
      required.push_back($sformatf("band with k = %0d", k));
      if (k > -16) begin
        required.push_back($sformatf("band with I1 on boundary %0d", k));
        required.push_back($sformatf("band with I1 one below boundary %0d", k));
      end
    end
    rst_n   = 1'b0;
    issued  = 0;
    next_ch = 0;
    errors  = 0;
    restart = '0;
    enable  = '0;
    saved   = '0;
    for (int ch = 0; ch < Channels; ch++) begin
      enable[ch]      = 1'b1;
      counts[ch]      = '{0, 0, 0, 0, 0};
      goal[ch]        = GoalPass;
      linger[ch]      = 0;
      seq[ch]         = 0;
      burst[ch]       = 0;
      ctx_valid[ch]   = 0;
      exp_state[ch]   = SUP_OFF;
      exp_freeze[ch]  = 0;
      exp_reseed[ch]  = 0;
      exp_save[ch]    = 0;
      exp_restore[ch] = 0;
      exp_first[ch]   = 0;
      // No timeout, a WARM timeout ahead of the settling, one between the
      // fine step and the failed window of TRACK at 256-QAM, and one beyond
      // the failed windows at the other constellations. The constellation
      // sets only the detector term of the hand-over and the TRACK limit.
      timeouts[ch]    = (ch % 4 == 0) ? 0 : (ch % 4 == 1) ? 2 : (ch % 4 == 2) ? 12 : 15;
      qam[ch]         = (ch % 2 == 0) ? QAM256 : qam_e'((ch / 2) % 4);
    end
    foreach (recs[k]) recs[k].live = 0;
    slot.valid   = 1'b0;
    gate.valid   = 1'b0;
    slc.valid    = 1'b0;
    met.valid    = 1'b0;
    seg.rd_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    wait (issued >= RunSlots);
    repeat (80) @(posedge clk);

    foreach (hits[name]) $display("%s: %0d", name, hits[name]);
    foreach (required[k]) begin
      if (!hits.exists(required[k])) begin
        errors++;
        $error("never covered: %s", required[k]);
      end
    end
    $display("%0d slots, %0d errors", issued, errors);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
