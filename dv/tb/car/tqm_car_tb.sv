// =============================================================================
// tqm_car_tb.sv : carrier recovery and coarse mixer testbench
// =============================================================================

module tqm_car_tb;
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
  import tqm_car_pkg::*;
  import tqm_rcv_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Run length
  // ---------------------------------------------------------------------------
  localparam int RandomSlots = 16 * 400;

  // The aid ends when C reaches K_f, about 600 symbols in, and the reduced
  // loop pulls in the rest of the offset. Acquisition therefore runs for the
  // default dwell without fd_lock.
  localparam int AcqSymbols = 8192;
  localparam real AidRange = 0.02;
  localparam int TrackSymbols = AcqSymbols + 3000;
  localparam int TrackSlots = 16 * TrackSymbols;
  localparam int TotalSlots = RandomSlots + TrackSlots;
  localparam int Ring = 32;
  localparam int Settled = 500;
  localparam int TRestart = TCarWr + 6;

  // ---------------------------------------------------------------------------
  // Recovery events of the tracking run, in symbols of the channel
  // ---------------------------------------------------------------------------
  localparam int JumpAt = AcqSymbols + 1500;  // the detector arms after 1,024 symbols
  localparam int JumpRamp = 8;
  localparam int FreezeAt = AcqSymbols + 2000;
  localparam int ChirpAt = FreezeAt - 200;
  localparam int FreezeLen = 44;
  localparam int ChirpLen = 2 * (FreezeAt + FreezeLen - ChirpAt);
  localparam real ChirpRate = 5.0e-5;  // cycles per symbol per symbol
  localparam real Drift = Pi * ChirpRate * FreezeLen * FreezeLen;  // rad, DCO held at a fixed frequency

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  tqm_slot_if slot ();
  tqm_seg_if #(.Width(CarCtxW)) seg ();
  tqm_eqout_if eqout ();
  tqm_cplx_if y ();
  tqm_slc_if slc ();
  tqm_err_if err ();
  tqm_gate_if gate ();
  tqm_coarse_if coarse ();
  tqm_met_if met ();
  tqm_mode_if mode ();
  tqm_win_if win ();
  tqm_mixwin_if mixwin ();
  tqm_need_if need ();

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tqm_car u_car (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .mode  (mode),
      .seg   (seg),
      .eqout (eqout),
      .y     (y),
      .slc   (slc),
      .err   (err),
      .gate  (gate),
      .coarse(coarse),
      .met   (met)
  );

  tqm_car_mix u_mix (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .win   (win),
      .mixwin(mixwin),
      .need  (need),
      .coarse(coarse)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  longint sin_table[1025];

  function automatic longint rnd(longint x, int s);
    if (s == 0) return x;
    return (x + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat(longint x, int w);
    longint hi = (longint'(1) <<< (w - 1)) - 1;
    longint lo = -(longint'(1) <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic longint wrap(longint x, int w);
    return x & ((longint'(1) <<< w) - 1);
  endfunction

  function automatic longint swrap(longint x, int w);
    longint v = wrap(x, w);
    if (v >= (longint'(1) <<< (w - 1))) v -= longint'(1) <<< w;
    return v;
  endfunction

  function automatic void trig(longint phase, output longint c, output longint s);
    longint m = wrap(rnd(phase, 12), 12);
    longint n = m % 1024;
    case (m / 1024)
      0: begin
        c = sin_table[1024-n];
        s = sin_table[n];
      end
      1: begin
        c = -sin_table[n];
        s = sin_table[1024-n];
      end
      2: begin
        c = -sin_table[1024-n];
        s = -sin_table[n];
      end
      default: begin
        c = sin_table[n];
        s = -sin_table[1024-n];
      end
    endcase
  endfunction

  function automatic longint radius(int qam);
    case (qam)
      0: return 14;
      1: return 30;
      2: return 86;
      3: return 158;
      default: return 282;
    endcase
  endfunction

  function automatic longint fd_scale(int qam);
    case (qam)
      0: return 3;
      1: return 5;
      2: return 24;
      3: return 36;
      default: return 21;
    endcase
  endfunction

  function automatic int aid_shift(int qam);
    case (qam)
      0: return 10;
      2: return 10;
      4: return 11;
      default: return 0;
    endcase
  endfunction

  // Loop shift after the change of the slot, limited at 0
  function automatic int loop_shift(int shift, int offset);
    return shift + offset < 0 ? 0 : shift + offset;
  endfunction

  function automatic int top_level(int qam);
    case (qam)
      0: return 3;
      1: return 5;
      2: return 7;
      3: return 11;
      default: return 15;
    endcase
  endfunction

  function automatic longint sgn(longint x);
    return x >= 0 ? 1 : -1;
  endfunction

  // Presets of the chapter, kp_mant kp_shift ki_mant ki_shift by width and order
  int preset[3][5][4] = '{
      '{
          '{175, 8, 238, 7},
          '{175, 9, 238, 8},
          '{167, 10, 226, 9},
          '{171, 11, 232, 10},
          '{165, 12, 224, 11}
      },
      '{
          '{173, 7, 235, 5},
          '{173, 8, 235, 6},
          '{165, 9, 224, 7},
          '{169, 10, 230, 8},
          '{163, 11, 221, 9}
      },
      '{
          '{199, 5, 169, 0},
          '{199, 6, 169, 1},
          '{190, 7, 161, 2},
          '{195, 8, 165, 3},
          '{188, 9, 159, 4}
      }
  };
  real natural[3] = '{0.015, 0.03, 0.15};

  // ---------------------------------------------------------------------------
  // Channel model state
  // ---------------------------------------------------------------------------
  longint theta_base[NumCh];
  longint mix_freq[NumCh];
  car_ctx_t model_ctx[NumCh];
  logic [CarCtxW-1:0] store[NumCh];
  bit started[NumCh];

  // carrier of the tracking run
  real carrier_phase[NumCh];
  real carrier_freq[NumCh];
  int symbols[NumCh];
  real error_power[NumCh];
  real fine_sum[NumCh];
  real total_sum[NumCh];
  int error_count[NumCh];
  int jump_dir[NumCh];
  bit chirp[NumCh];
  int lock_at[NumCh];
  real acq_total[NumCh];
  real freeze_error[NumCh];
  real freeze_slope[NumCh];
  real start_freq[NumCh];
  real track_freq[NumCh];
  sweep_model_t sweep_ref[NumCh];
  int jumps_seen[NumCh];
  int jumps_up[NumCh];

  // ---------------------------------------------------------------------------
  // Slot records
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    slot_t       desc;
    logic [4:0]  off_mid;
    logic [4:0]  off_on;
    smp_t [3:0]  smp_mid;
    smp_t [3:0]  smp_on;
    logic [4:0]  consumed;
    logic        freeze;
    cplx_t       z;
    dec_t        a;
    cplx_t       e;
    mix_t [3:0]  mix_mid;
    mix_t [3:0]  mix_on;
    cplx_t       y;
    cplx_t       err_ffe;
    logic [31:0] car_freq;
    logic [23:0] coarse;
    logic        fd_lock;
    logic        sweep_expired;
    logic        phase_jump;
    logic        phase_dir;
    logic        phase_dir_valid;
    car_ctx_t    wr;
  } rec_t;

  rec_t rec[Ring];
  int errors;
  int checks;

  // path coverage of the random run
  int cold_steps;
  int expiries;
  int restores;
  int saves;
  int coasts;
  int freq_coasts;
  int freq_guards;
  int fd_steps;
  int aid_off;
  int third_steps;
  int lock_gains;
  int narrow_gains;

  function automatic mix_t mix_one(smp_t x, longint phase);
    longint c, s;
    mix_t u;
    trig(phase, c, s);
    u.i = MixW'(sat(rnd(x.i * c + x.q * s, 14), MixW));
    u.q = MixW'(sat(rnd(x.q * c - x.i * s, 14), MixW));
    return u;
  endfunction

  function automatic cplx_t rand_cplx(int range);
    cplx_t v;
    v.i = DataW'($urandom_range(0, 2 * range) - range);
    v.q = DataW'($urandom_range(0, 2 * range) - range);
    return v;
  endfunction

  function automatic int rand_level(int top);
    return 2 * $urandom_range(0, top) - top;
  endfunction

  function automatic int slice(longint v, int top);
    longint level = 2 * (v >>> 10) + 1;
    if (level > top) level = top;
    if (level < -top) level = -top;
    return int'(level);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and reference for one slot
  // ---------------------------------------------------------------------------
  task automatic make_slot(int n, output rec_t r);
    int ch = n % NumCh;
    bit track = n >= RandomSlots;
    car_ctx_t ctx;
    longint phi0, integ0, coarse0, save_fine0, save_coarse0, slope0, slope1;
    longint avg1_0, avg2_0, avg1_1, avg2_1, coast;
    longint fav1_0, fav2_0, fav1_1, fav2_1;
    longint delta, integ1, coarse1, integ2, prop, phi1, pd, fd_term, step;
    longint c, s, yi, yq, base, freq, sweep_off, mixer;
    fd_model_t fd_next;
    jump_model_t jump_next;
    longint fd_err;
    bit fd_lock, phase_jump, phase_dir, phase_dir_valid, advanced, expired;
    bit hold, third, aid;
    cfg_car_gain_t gain;
    int mode, qam, width, top, sym, kp_shift, ki_shift;

    r = '{default: '0};
    r.valid = track || ($urandom_range(0, 9) != 0);
    if (!r.valid) return;

    // descriptor
    r.desc = slot_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    r.desc.ch = ChW'(ch);
    r.desc.init = !started[ch] || (!track && $urandom_range(0, 49) == 0);
    r.desc.restore = !track && $urandom_range(0, 15) == 0;
    r.desc.save = !track && $urandom_range(0, 15) == 0;
    r.desc.cfg.mode.qam = qam_e'($urandom_range(0, 4));
    mode = $urandom_range(0, 9);
    r.desc.mode.car_mode = car_mode_e'(mode < 5 ? 2 : mode < 8 ? 1 : mode == 8 ? 0 : 3);
    r.desc.mode.state = sup_state_e'($urandom_range(0, 5));
    r.desc.cfg.sweep.step = 16'($urandom_range(0, 4000));
    r.desc.cfg.sweep.range = 16'($urandom_range(0, 20000));
    r.desc.cfg.sweep.dwell = 16'($urandom_range(0, 3));
    if ($urandom_range(0, 2) == 0) r.desc.cfg.adapt.offload_shift = 5'd31;
    r.freeze = !track && $urandom_range(0, 9) == 0;
    started[ch] = 1'b1;

    if (track) begin
      sym = symbols[ch];
      qam = ch % 5;
      width = (ch / 5) % 3;
      r.desc.init = sym == 0 || sym == AcqSymbols;
      if (sym == AcqSymbols) begin
        carrier_freq[ch]  = track_freq[ch];
        carrier_phase[ch] = 0.002 * ($urandom_range(0, 2) - 1.0);
      end
      r.desc.cfg.mode.qam = qam_e'(qam);
      r.desc.mode.car_mode = sym < AcqSymbols ? CAR_FD : CAR_DD;
      // The narrow preset tracks in TRACK as a second-order loop, the wider
      // ones in LOCKED with the slope. The gain word is reprogrammed at the
      // hand-over so that the LOCKED shift change lands on the wider preset.
      r.desc.mode.state = sym < AcqSymbols ? SUP_ACQUIRE : width == 0 ? SUP_TRACK : SUP_LOCKED;
      // A dwell without a step reports expiry and keeps the offset at 0
      r.desc.cfg.sweep = '0;
      r.desc.cfg.sweep.dwell = 16'd1;
      if (r.desc.mode.state == SUP_LOCKED) begin
        r.desc.cfg.car_gain.kp_mant  = 8'(preset[width][qam][0]);
        r.desc.cfg.car_gain.kp_shift = 5'(preset[width][qam][1] + 1);
        r.desc.cfg.car_gain.ki_mant  = 8'(preset[width][qam][2]);
        r.desc.cfg.car_gain.ki_shift = 5'(preset[width][qam][3] + 2);
      end else begin
        r.desc.cfg.car_gain.kp_mant  = 8'(preset[0][qam][0]);
        r.desc.cfg.car_gain.kp_shift = 5'(preset[0][qam][1]);
        r.desc.cfg.car_gain.ki_mant  = 8'(preset[0][qam][2]);
        r.desc.cfg.car_gain.ki_shift = 5'(preset[0][qam][3]);
      end
      r.desc.cfg.adapt.offload_shift = ch >= 10 && !chirp[ch] ? 5'd10 : 5'd31;
      r.desc.cfg.rate_ratio = 16'h8000;
      r.freeze = chirp[ch] && sym >= FreezeAt && sym < FreezeAt + FreezeLen;
    end

    // windows and need
    r.off_mid = 5'($urandom_range(0, 31));
    r.off_on  = 5'($urandom_range(0, 31));
    for (int k = 0; k < 4; k++) begin
      r.smp_mid[k] = smp_t'($urandom());
      r.smp_on[k]  = smp_t'($urandom());
    end
    r.consumed = 5'($urandom_range(0, 31));

    // equalizer outputs
    top = top_level(r.desc.cfg.mode.qam);
    if (track) begin
      real angle, amp_i, amp_q;
      int ai, aq;
      do begin
        ai = rand_level(top);
        aq = rand_level(top);
      end while ((qam == 1 && ai * ai >= 25 && aq * aq >= 25) ||
                 (qam == 3 && ai * ai >= 81 && aq * aq >= 81));
      angle = 2.0 * Pi * carrier_phase[ch];
      amp_i = 512.0 * (ai * $cos(angle) - aq * $sin(angle)) + $urandom_range(0, 16) - 8.0;
      amp_q = 512.0 * (ai * $sin(angle) + aq * $cos(angle)) + $urandom_range(0, 16) - 8.0;
      r.z.i = DataW'(sat(longint'($floor(amp_i + 0.5)), DataW));
      r.z.q = DataW'(sat(longint'($floor(amp_q + 0.5)), DataW));
    end else begin
      r.z   = rand_cplx($urandom_range(0, 3) == 0 ? 32767 : 8000);
      r.a.i = DecW'(rand_level(15));
      r.a.q = DecW'(rand_level(15));
      r.e   = rand_cplx($urandom_range(0, 3) == 0 ? 32767 : 1000);
    end

    // coarse mixer
    base = r.desc.init ? 0 : theta_base[ch];
    freq = r.desc.init ? 0 : mix_freq[ch];
    for (int k = 0; k < 4; k++) begin
      r.mix_mid[k] = mix_one(r.smp_mid[k], wrap(base + (r.off_mid + k) * freq, 24));
      r.mix_on[k]  = mix_one(r.smp_on[k], wrap(base + (r.off_on + k) * freq, 24));
    end
    theta_base[ch] = wrap(base + r.consumed * freq, 24);

    // symbol start
    ctx = r.desc.init ? '0 : model_ctx[ch];
    phi0 = ctx.phi;
    integ0 = r.desc.restore ? ctx.save_fine : ctx.integ;
    coarse0 = r.desc.restore ? ctx.save_coarse : ctx.coarse;
    save_fine0 = ctx.save_fine;
    save_coarse0 = ctx.save_coarse;
    slope0 = longint'($signed(ctx.slope));
    avg1_0 = longint'($signed(ctx.slope_avg1));
    avg2_0 = longint'($signed(ctx.slope_avg2));
    fav1_0 = longint'($signed(ctx.freq_avg1));
    fav2_0 = longint'($signed(ctx.freq_avg2));
    mode = int'(r.desc.mode.car_mode);
    qam = int'(r.desc.cfg.mode.qam);
    hold = r.freeze || !(mode == 1 || mode == 2);

    // metrics of the previous symbol, from the state read
    r.fd_lock = ctx.fd.count == FdCountW'(FdLockRun);
    r.phase_jump = ctx.jump_seen;
    r.phase_dir = ctx.jump_dir;
    r.phase_dir_valid = ctx.jump_valid;

    // sweep on the sequencer state of the slot
    begin
      longint last_offset = sweep_ref[ch].offset;
      sweep_model(sweep_ref[ch], r.desc.mode.state, r.fd_lock, r.freeze, r.desc.cfg.sweep, advanced,
                  expired);
      r.sweep_expired = expired;
      if (expired) expiries++;
      if (r.desc.mode.state == SUP_COLD && sweep_ref[ch].offset != last_offset) cold_steps++;
    end
    sweep_off = rsat(sweep_ref[ch].offset * longint'(r.desc.cfg.rate_ratio), 8, 24);

    // offload
    delta = (hold || r.desc.cfg.adapt.offload_shift == 31) ? 0 :
        integ0 >>> r.desc.cfg.adapt.offload_shift;
    integ1 = integ0 - delta;
    coarse1 = swrap(coarse0 + rnd(delta * longint'(r.desc.cfg.rate_ratio), 16), 32);

    // derotation
    trig(phi0, c, s);
    yi = sat(rnd(r.z.i * c + r.z.q * s, 14), 16);
    yq = sat(rnd(r.z.q * c - r.z.i * s, 14), 16);
    r.y.i = DataW'(yi);
    r.y.q = DataW'(yq);

    if (track) begin
      r.a.i = DecW'(slice(yi, top));
      r.a.q = DecW'(slice(yq, top));
      r.e.i = DataW'(sat(yi - 512 * r.a.i, 16));
      r.e.q = DataW'(sat(yq - 512 * r.a.q, 16));
    end

    // phase detector
    if (mode == 2) pd = sat(rnd(yq * r.a.i - yi * r.a.q, 4), 16);
    else if (mode == 1 && yi * yi + yq * yq > (radius(qam) <<< 18))
      pd = sat(rnd(fd_scale(qam) * (yq * sgn(yi) - yi * sgn(yq)), 3), 16);
    else pd = 0;

    // detectors
    fd_model(fd_unpack(ctx.fd), yi, yq, qam, r.desc.init || mode != 1, r.freeze, fd_next, fd_err,
             fd_lock);
    jump_model(jump_unpack(ctx.jump), pd, longint'($signed(r.e.i)), longint'($signed(r.e.q)), qam,
               r.desc.init || mode != 2 || r.desc.mode.state != SUP_LOCKED, r.freeze, jump_next,
               phase_jump, phase_dir, phase_dir_valid);

    // loop terms of the slot's state, with the detector state read
    third = r.desc.mode.state inside {SUP_LOCKED, SUP_WARM};
    aid = aid_shift(qam) != 0 && r.desc.mode.state == SUP_ACQUIRE && mode == 1 &&
        longint'($signed(ctx.fd.coh)) < level_k[qam];
    fd_term = aid ? sat(longint'($signed(ctx.fd.freq)), 16) <<< (16 - aid_shift(qam)) : 0;
    gain = r.desc.cfg.car_gain;
    kp_shift = int'(gain.kp_shift);
    ki_shift = int'(gain.ki_shift);
    if (mode == 1 && qam == 3) begin
      kp_shift += 2;
      ki_shift += 4;
    end else if (mode == 2 && third) begin
      kp_shift = loop_shift(kp_shift, -1);
      ki_shift = loop_shift(ki_shift, -2);
    end

    if (!r.desc.init && r.desc.restore) restores++;
    if (!r.desc.init && r.desc.save) saves++;
    if (hold && third && slope0 != 0) coasts++;
    if (!hold && aid && fd_term != 0) fd_steps++;
    if (!hold && !aid && r.desc.mode.state == SUP_ACQUIRE && mode == 1 && ctx.fd.freq != 0)
      aid_off++;
    if (!hold && third && mode == 2 && slope0 != 0) third_steps++;
    if (!hold && third && mode == 2 && pd != 0) lock_gains++;
    if (!hold && mode == 1 && qam == 3 && pd != 0) narrow_gains++;

    if (hold) begin
      // coast on 2 V1 - V2, moved on by the slope term in every held slot
      coast = 2 * avg1_0 - avg2_0;
      if (slope0 - coast <= -4096 || slope0 - coast >= 4096) coast = slope0;
      if (integ1 - (2 * fav1_0 - fav2_0) > -(64'sd1 <<< 19) &&
          integ1 - (2 * fav1_0 - fav2_0) < (64'sd1 <<< 19)) begin
        fav1_1 = swrap(fav1_0 + coast, 32);
        fav2_1 = swrap(fav2_0 + coast, 32);
        if (third) freq_coasts++;
      end else begin
        fav1_1 = swrap(integ1 + coast, 32);
        fav2_1 = fav1_1;
        if (third) freq_guards++;
      end
      integ2 = third ? swrap(2 * fav1_1 - fav2_1, 32) : integ1;
      prop   = 0;
      slope1 = third ? slope0 : 0;
      avg1_1 = third ? avg1_0 : 0;
      avg2_1 = third ? avg2_0 : 0;
      if (!third) begin
        fav1_1 = integ2;
        fav2_1 = integ2;
      end
    end else begin
      step   = swrap(rnd(256 * longint'(gain.ki_mant) * pd, ki_shift), 32);
      prop   = rnd(256 * longint'(gain.kp_mant) * pd, kp_shift);
      integ2 = swrap(integ1 + step + fd_term + (third && mode == 2 ? slope0 : 0), 32);
      slope1 = third && mode == 2 ? sat(slope0 + (step >>> 6), 24) : 0;
      avg1_1 = third && mode == 2 ? avg1_0 + rnd(slope0 - avg1_0, 10) : 0;
      avg2_1 = third && mode == 2 ? avg2_0 + rnd(avg1_0 - avg2_0, 10) : 0;
      // integrator averages with the offload of the slot taken out
      if (third && mode == 2) begin
        fav1_1 = swrap(fav1_0 - delta + rnd(integ2 - (fav1_0 - delta), 10), 32);
        fav2_1 = swrap(fav2_0 - delta + rnd((fav1_0 - delta) - (fav2_0 - delta), 10), 32);
      end else begin
        fav1_1 = integ2;
        fav2_1 = integ2;
      end
    end
    phi1 = wrap(phi0 + (integ2 >>> 8) + prop, 24);

    // error rotation
    r.err_ffe.i = DataW'(sat(rnd(r.e.i * c - r.e.q * s, 14), 16));
    r.err_ffe.q = DataW'(sat(rnd(r.e.i * s + r.e.q * c, 14), 16));

    // write back
    mixer = swrap(rnd(coarse1, 8) + sweep_off, 24);
    r.car_freq = 32'(integ1);
    r.coarse = 24'(mixer);
    r.wr = ctx;
    r.wr.phi = 24'(phi1);
    r.wr.integ = 32'(integ2);
    r.wr.coarse = 32'(coarse1);
    r.wr.save_fine = r.desc.save ? 32'(integ2) : 32'(save_fine0);
    r.wr.save_coarse = r.desc.save ? 32'(coarse1) : 32'(save_coarse0);
    r.wr.slope = SlopeW'(slope1);
    r.wr.slope_avg1 = SlopeW'(avg1_1);
    r.wr.slope_avg2 = SlopeW'(avg2_1);
    r.wr.freq_avg1 = 32'(fav1_1);
    r.wr.freq_avg2 = 32'(fav2_1);
    r.wr.fd = fd_pack(fd_next);
    r.wr.jump = jump_pack(jump_next);
    r.wr.jump_seen = phase_jump;
    r.wr.jump_dir = phase_dir;
    r.wr.jump_valid = phase_dir_valid;
    model_ctx[ch] = r.wr;
    mix_freq[ch] = mixer;

    // carrier of the next symbol, with the coarse frequency that the mixer removes
    if (track) begin
      real err_angle;
      err_angle =
          $atan2(real'(yq) * r.a.i - real'(yi) * r.a.q, real'(yi) * r.a.i + real'(yq) * r.a.q);
      if (sym >= AcqSymbols - 256 && sym < AcqSymbols) begin
        acq_total[ch] += (real'(integ2) / 4294967296.0 + 2.0 * real'(coarse1) / 4294967296.0) / 256.0;
      end
      if (sym == FreezeAt) freeze_slope[ch] = real'(slope0) / 4294967296.0;
      if (sym == FreezeAt + FreezeLen) freeze_error[ch] = err_angle;
      if (sym >= TrackSymbols - Settled) begin
        error_power[ch] += err_angle * err_angle;
        error_count[ch]++;
        fine_sum[ch] += real'(integ2) / 4294967296.0;
        total_sum[ch] += real'(integ2) / 4294967296.0 + 2.0 * real'(coarse1) / 4294967296.0;
      end
      if (chirp[ch] && sym >= ChirpAt && sym < ChirpAt + ChirpLen) begin
        carrier_freq[ch] += sym < ChirpAt + ChirpLen / 2 ? ChirpRate : -ChirpRate;
      end
      carrier_phase[ch] += carrier_freq[ch] - 2.0 * real'(freq) / 16777216.0;
      if (sym >= JumpAt && sym < JumpAt + JumpRamp) begin
        carrier_phase[ch] += 0.25 * jump_dir[ch] / JumpRamp;
      end
      carrier_phase[ch] -= $floor(carrier_phase[ch]);
      symbols[ch]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------
  task automatic fail(string what, int n, logic [1023:0] got, logic [1023:0] want);
    errors++;
    if (errors <= 20) $error("slot %0d ch %0d %s: got %h want %h", n, n % NumCh, what, got, want);
  endtask

  function automatic int slot_at(int t, int age);
    if (t < age || (t - age) % SlotCycles != 0) return -1;
    if ((t - age) / SlotCycles >= TotalSlots) return -1;
    return (t - age) / SlotCycles;
  endfunction

  function automatic bit live(int n);
    return n >= 0 && rec[n%Ring].valid;
  endfunction

  task automatic drive(int t);
    int n;

    n = slot_at(t, 0);
    if (n >= 0) make_slot(n, rec[n%Ring]);
    slot.valid = live(n);
    slot.slot = live(n) ? rec[n%Ring].desc : slot_t'('0);

    // A restart runs after the channel's write and before its next issue
    n = slot_at(t, TRestart);
    mode.restart = '0;
    if (n >= 0 && ((n < RandomSlots - NumCh && $urandom_range(
            0, 19
        ) == 0) || (n >= RandomSlots - NumCh && n < RandomSlots))) begin
      mode.restart[n%NumCh] = 1'b1;
      sweep_ref[n%NumCh] = sweep_reset_model();
    end

    n = slot_at(t, TCarRd + 1);
    seg.rd_valid = live(n);
    seg.rd_data = live(n) ? store[n%NumCh] : '0;

    n = slot_at(t, TWinMid + LBuf);
    win.rsp_valid = live(n);
    win.rsp_off = live(n) ? rec[n%Ring].off_mid : '0;
    win.rsp_smp = live(n) ? rec[n%Ring].smp_mid : '0;
    n = slot_at(t, TWinOn + LBuf);
    if (live(n)) begin
      win.rsp_valid = 1'b1;
      win.rsp_off   = rec[n%Ring].off_on;
      win.rsp_smp   = rec[n%Ring].smp_on;
    end

    n = slot_at(t, TGate);
    gate.valid = live(n);
    gate.gate = '0;
    gate.gate.freeze = live(n) && rec[n%Ring].freeze;

    n = slot_at(t, TNeed);
    need.valid = live(n);
    need.consumed = live(n) ? rec[n%Ring].consumed : '0;
    need.need = '0;

    n = slot_at(t, TEqOut);
    eqout.valid = live(n);
    eqout.ffe = live(n) ? rec[n%Ring].z : '0;

    n = slot_at(t, TSlc);
    slc.valid = live(n);
    slc.res = slc_res_t'($urandom());
    slc.res.dec = live(n) ? rec[n%Ring].a : '0;
    slc.res.err = live(n) ? rec[n%Ring].e : '0;
  endtask

  task automatic check(int t);
    int n;
    int mid, on;

    mid = slot_at(t, TMixMid);
    on  = slot_at(t, TMixOn);
    checks++;
    if (mixwin.valid !== (live(mid) || live(on))) fail("mixwin.valid", t, mixwin.valid, 0);
    if (live(mid) && mixwin.smp !== rec[mid%Ring].mix_mid)
      fail("mixed mid window", mid, mixwin.smp, rec[mid%Ring].mix_mid);
    if (live(on) && mixwin.smp !== rec[on%Ring].mix_on)
      fail("mixed on-time window", on, mixwin.smp, rec[on%Ring].mix_on);

    n = slot_at(t, TY);
    if (y.valid !== live(n)) fail("y.valid", t, y.valid, live(n));
    if (live(n) && y.data !== rec[n%Ring].y) fail("y", n, y.data, rec[n%Ring].y);

    n = slot_at(t, TMet);
    if (live(n) && met.car_freq !== rec[n%Ring].car_freq)
      fail("met.car_freq", n, met.car_freq, rec[n%Ring].car_freq);
    if (live(
            n
        ) && {met.fd_lock, met.sweep_expired, met.phase_jump, met.phase_dir, met.phase_dir_valid}
            !== {rec[n%Ring].fd_lock, rec[n%Ring].sweep_expired, rec[n%Ring].phase_jump,
                 rec[n%Ring].phase_dir, rec[n%Ring].phase_dir_valid})
      fail("met flags", n, {
           met.fd_lock, met.sweep_expired, met.phase_jump, met.phase_dir, met.phase_dir_valid}, {
           rec[n%Ring].fd_lock,
           rec[n%Ring].sweep_expired,
           rec[n%Ring].phase_jump,
           rec[n%Ring].phase_dir,
           rec[n%Ring].phase_dir_valid
           });
    if (live(n) && n >= RandomSlots) begin
      int ch = n % NumCh;
      if (met.fd_lock === 1'b1 && lock_at[ch] < 0) lock_at[ch] = (n - RandomSlots) / NumCh;
      if (met.phase_jump === 1'b1) begin
        jumps_seen[ch]++;
        if (met.phase_dir === 1'b1) jumps_up[ch]++;
      end
    end

    n = slot_at(t, TErr);
    if (err.valid !== live(n)) fail("err.valid", t, err.valid, live(n));
    if (live(n) && err.ffe !== rec[n%Ring].err_ffe)
      fail("err.ffe", n, err.ffe, rec[n%Ring].err_ffe);

    n = slot_at(t, TCoarse);
    if (coarse.valid !== live(n)) fail("coarse.valid", t, coarse.valid, live(n));
    if (live(n) && coarse.freq !== rec[n%Ring].coarse)
      fail("coarse.freq", n, coarse.freq, rec[n%Ring].coarse);

    n = slot_at(t, TCarWr);
    if (seg.wr_valid !== live(n)) fail("seg.wr_valid", t, seg.wr_valid, live(n));
    if (live(n) && seg.wr_data !== rec[n%Ring].wr)
      fail("segment write", n, seg.wr_data, rec[n%Ring].wr);
    if (seg.wr_valid === 1'b1 && n >= 0) store[n%NumCh] = seg.wr_data;
  endtask

  // ---------------------------------------------------------------------------
  // Convergence
  // ---------------------------------------------------------------------------
  task automatic report_recovery();
    int jumps = 0;
    $display("paths: %0d sweep steps on COLD, %0d expiries, %0d restores, %0d saves", cold_steps,
             expiries, restores, saves);
    $display("paths: %0d coasts, %0d aided, %0d unaided FD steps, %0d third-order", coasts,
             fd_steps, aid_off, third_steps);
    $display("paths: %0d lock gains, %0d narrow FD gains", lock_gains, narrow_gains);
    $display("paths: %0d frequency coasts on the averages, %0d on the integrator", freq_coasts,
             freq_guards);
    if (cold_steps < 20 || expiries < 20 || restores < 20 || saves < 20 || coasts < 20
        || fd_steps < 20 || aid_off < 20 || third_steps < 20 || lock_gains < 20
        || narrow_gains < 20 || freq_coasts < 20 || freq_guards < 1) begin
      errors++;
      $error("a recovery path was exercised fewer than 20 times");
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      // The outer ring of 16-QAM holds only the corners, whose fourth powers
      // coincide, so the aid and the reduced loop pull in without self-noise.
      // Offsets beyond the 2% of the sweep positions and the other
      // constellations are reported only.
      real size = start_freq[ch] > 0.0 ? start_freq[ch] : -start_freq[ch];
      bit  clean = ch % 5 == 0 && size <= AidRange;
      real miss = acq_total[ch] - start_freq[ch];
      real limit = 0.05 * size;
      $display("acquire ch %0d M-code %0d: offset %e, loop %e after %0d symbols, fd_lock at %0d",
               ch, ch % 5, start_freq[ch], acq_total[ch], AcqSymbols, lock_at[ch]);
      if (clean && lock_at[ch] < 0) begin
        errors++;
        $error("ch %0d: no fd_lock within %0d symbols of acquisition", ch, AcqSymbols);
      end
      if (clean && (miss > limit || miss < -limit)) begin
        errors++;
        $error("ch %0d: loop frequency %e after acquisition, offset %e", ch, acq_total[ch],
               start_freq[ch]);
      end
      if (chirp[ch]) begin
        real miss = freeze_slope[ch] - ChirpRate;
        $display("freeze ch %0d: slope %e, phase error %0.4f rad after %0d symbols, %0.4f unaided",
                 ch, freeze_slope[ch], freeze_error[ch], FreezeLen, Drift);
        if (miss > 0.2 * ChirpRate || miss < -0.2 * ChirpRate) begin
          errors++;
          $error("ch %0d: slope %e at the freeze, chirp %e", ch, freeze_slope[ch], ChirpRate);
        end
      end else if (jump_dir[ch] != 0) begin
        $display("jump ch %0d: %0d reported, %0d upwards, for a turn of %0d quarter", ch,
                 jumps_seen[ch], jumps_up[ch], jump_dir[ch]);
        jumps += jumps_seen[ch];
        if (jumps_seen[ch] > 1) begin
          errors++;
          $error("ch %0d: one jump reported %0d times", ch, jumps_seen[ch]);
        end
      end else if (jumps_seen[ch] != 0) begin
        errors++;
        $error("ch %0d: %0d phase jumps reported without a jump", ch, jumps_seen[ch]);
      end
    end
    if (jumps == 0) begin
      errors++;
      $error("no phase jump reported");
    end
  endtask

  task automatic report_tracking();
    for (int ch = 0; ch < NumCh; ch++) begin
      int  qam = ch % 5;
      int  width = (ch / 5) % 3;
      real rms = $sqrt(error_power[ch] / error_count[ch]);
      real fine = fine_sum[ch] / error_count[ch];
      real total = total_sum[ch] / error_count[ch];
      real miss = total - carrier_freq[ch];
      real limit = 0.02 * (carrier_freq[ch] > 0.0 ? carrier_freq[ch] : -carrier_freq[ch]);
      $display(
          "track ch %0d M-code %0d wnT %0.3f: offset %e, fine %e, total %e, rms phase %0.4f rad",
          ch, qam, natural[width], carrier_freq[ch], fine, total, rms);
      if (rms > 0.02) begin
        errors++;
        $error("ch %0d: residual phase %0.4f rad after %0d symbols", ch, rms, TrackSymbols);
      end
      if (miss > limit || miss < -limit) begin
        errors++;
        $error("ch %0d: frequency %e, expected %e", ch, total, carrier_freq[ch]);
      end
      if (ch >= 10 && !chirp[ch] && (fine > 10.0 * limit || fine < -10.0 * limit)) begin
        errors++;
        $error("ch %0d: offload left %e of %e in the integrator", ch, fine, carrier_freq[ch]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int cycle;

  initial begin
    for (int n = 0; n <= 1024; n++) begin
      sin_table[n] = longint'($floor(16384.0 * $sin(Pi * n / 2048.0) + 0.5));
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      for (int b = 0; b < CarCtxW; b++) store[ch][b] = 1'($urandom_range(0, 1));
      sweep_ref[ch] = sweep_reset_model();
      jump_dir[ch] = ch < 10 && ch % 2 == 0 ? (ch % 4 == 0 ? 1 : -1) : 0;
      chirp[ch] = ch == 12 || ch == 14;
      lock_at[ch] = -1;
      acq_total[ch] = 0.0;
      freeze_error[ch] = 0.0;
      freeze_slope[ch] = 0.0;
      jumps_seen[ch] = 0;
      jumps_up[ch] = 0;
      theta_base[ch] = 0;
      mix_freq[ch] = 0;
      model_ctx[ch] = '0;
      started[ch] = 1'b0;
      carrier_phase[ch] = 0.002 * ($urandom_range(0, 2) - 1.0);
      carrier_freq[ch] = (0.01 + 0.0007 * ch) * (ch % 2 == 0 ? 1.0 : -1.0);
      start_freq[ch] = carrier_freq[ch];
      track_freq[ch] = 0.04 * natural[(ch/5)%3] / (2.0 * Pi) * (ch % 2 == 0 ? 1.0 : -1.0);
      symbols[ch] = 0;
      error_power[ch] = 0.0;
      fine_sum[ch] = 0.0;
      total_sum[ch] = 0.0;
      error_count[ch] = 0;
    end
    for (int k = 0; k < Ring; k++) rec[k] = '{default: '0};
    derive_constants();
    errors = 0;
    checks = 0;
    cold_steps = 0;
    restores = 0;
    saves = 0;
    coasts = 0;
    freq_coasts = 0;
    freq_guards = 0;
    fd_steps = 0;
    aid_off = 0;
    third_steps = 0;
    lock_gains = 0;
    narrow_gains = 0;
    expiries = 0;

    rst_n = 1'b0;
    drive(-1);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < TotalSlots * SlotCycles + TCarWr + 8; cycle++) begin
      drive(cycle);
      check(cycle);
      @(negedge clk);
    end

    report_recovery();
    report_tracking();
    $display("%0d cycles checked, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $error("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
