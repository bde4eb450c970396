// =============================================================================
// tqm_rcv_ref_pkg.sv : recovery block reference models
// =============================================================================

package tqm_rcv_ref_pkg;
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  function automatic longint asr(longint x, int s);
    return x >>> s;
  endfunction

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

  function automatic longint rsat(longint x, int s, int w);
    return sat(rnd(x, s), w);
  endfunction

  function automatic int msb(longint x);
    int pos = 0;
    for (int b = 0; b < 63; b++) if (x >= (longint'(1) <<< b)) pos = b;
    return pos;
  endfunction

  // ---------------------------------------------------------------------------
  // Constellation constants, derived from the points
  // ---------------------------------------------------------------------------
  longint ring_t[5];
  longint scale_g[5];
  longint level_k[5];
  longint rsq[32];

  function automatic int levels_of(int code);
    case (code)
      0: return 4;
      1: return 6;
      2: return 8;
      3: return 12;
      default: return 16;
    endcase
  endfunction

  function automatic bit kept(int code, int ai, int aq);
    int mi = ai < 0 ? -ai : ai;
    int mq = aq < 0 ? -aq : aq;
    if (code == 1) return !(mi == 5 && mq == 5);
    if (code == 3) return !(mi >= 9 && mq >= 9);
    return 1'b1;
  endfunction

  task automatic derive_constants();
    int radius[5] = '{14, 30, 66, 126, 282};
    for (int code = 0; code < 5; code++) begin
      int lv = levels_of(code);
      real es = 0.0, cnt = 0.0, mi = 0.0, mq = 0.0, cf;
      for (int i = -lv + 1; i < lv; i += 2) begin
        for (int q = -lv + 1; q < lv; q += 2) begin
          if (kept(code, i, q)) begin
            cnt += 1.0;
            es += real'(i * i + q * q);
          end
        end
      end
      es = es / cnt;
      for (int i = -lv + 1; i < lv; i += 2) begin
        for (int q = -lv + 1; q < lv; q += 2) begin
          if (kept(code, i, q) && i * i + q * q > radius[code]) begin
            real re2 = real'(i * i - q * q), im2 = real'(2 * i * q);
            mi += (re2 * re2 - im2 * im2) / cnt;
            mq += (2.0 * re2 * im2) / cnt;
          end
        end
      end
      cf = (mi * mi + mq * mq) / (es ** 4);
      ring_t[code] = longint'($floor(real'(radius[code]) * (2.0 ** 24) / es + 0.5));
      scale_g[code] = longint'($floor(128.0 / (Pi * cf) + 0.5));
      level_k[code] = longint'($floor((2.0 ** 18) * cf + 0.5));
    end
    for (int h = 0; h < 2; h++) begin
      for (int f = 0; f < 16; f++) begin
        rsq[16*h+f] = longint
            '($floor((2.0 ** 15) / $sqrt((1.0 + (real'(f) + 0.5) / 16.0) * (2.0 ** h)) + 0.5));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frequency detector reference
  // ---------------------------------------------------------------------------
  typedef struct {longint wpi, wpq, pfreq, pcoh, power, gain, shift, freq, coh, count;} fd_model_t;

  function automatic fd_model_t fd_reset_model();
    fd_model_t m;
    m = '{default: 0};
    m.power = longint'(1) <<< 24;
    m.gain = rsq[0];
    m.shift = 15;
    return m;
  endfunction

  function automatic fd_model_t fd_unpack(fd_state_t s);
    fd_model_t m;
    m.wpi   = longint'($signed(s.wprev.i));
    m.wpq   = longint'($signed(s.wprev.q));
    m.pfreq = longint'($signed(s.pfreq));
    m.pcoh  = longint'($signed(s.pcoh));
    m.power = longint'(s.power);
    m.gain  = longint'(s.gain);
    m.shift = longint'(s.shift);
    m.freq  = longint'($signed(s.freq));
    m.coh   = longint'($signed(s.coh));
    m.count = longint'(s.count);
    return m;
  endfunction

  function automatic fd_state_t fd_pack(fd_model_t m);
    fd_state_t s;
    s.wprev.i = DataW'(m.wpi);
    s.wprev.q = DataW'(m.wpq);
    s.pfreq   = DataW'(m.pfreq);
    s.pcoh    = DataW'(m.pcoh);
    s.power   = FdPowerW'(m.power);
    s.gain    = FdGainW'(m.gain);
    s.shift   = FdShiftW'(m.shift);
    s.freq    = FdFreqW'(m.freq);
    s.coh     = FdCohW'(m.coh);
    s.count   = FdCountW'(m.count);
    return s;
  endfunction

  function automatic bit fd_same(fd_model_t a, fd_model_t b);
    return a.wpi == b.wpi && a.wpq == b.wpq && a.pfreq == b.pfreq && a.pcoh == b.pcoh
        && a.power == b.power && a.gain == b.gain && a.shift == b.shift && a.freq == b.freq
        && a.coh == b.coh && a.count == b.count;
  endfunction

  task automatic fd_model(input fd_model_t s, input longint yi, input longint yq, input int code,
                          input bit clear, input bit hold, output fd_model_t n, output longint err,
                          output bit lock);
    longint ui, uq, vi, vq, wi, wq, lead, frac;
    if (clear) begin
      n = fd_reset_model();
      err = 0;
      lock = 0;
      return;
    end
    if (hold) begin
      n = s;
      err = sat(s.freq, 16);
      lock = s.count == FdLockRun;
      return;
    end
    n  = s;
    ui = rsat(yi * s.gain, int'(s.shift), 16);
    uq = rsat(yq * s.gain, int'(s.shift), 16);
    vi = rsat(ui * ui - uq * uq, 12, 16);
    vq = rsat(ui * uq, 11, 16);
    if (ui * ui + uq * uq >= ring_t[code]) begin
      wi = rsat(vi * vi - vq * vq, 13, 16);
      wq = rsat(vi * vq, 12, 16);
    end else begin
      wi = 0;
      wq = 0;
    end
    n.pfreq = rsat(wq * s.wpi - wi * s.wpq, 12, 16);
    n.pcoh  = rsat(wi * s.wpi + wq * s.wpq, 12, 16);
    n.wpi   = wi;
    n.wpq   = wq;
    n.freq  = s.freq - asr(s.freq, 4) + asr(s.pfreq * scale_g[code], 8);
    n.coh   = s.coh - asr(s.coh, 10) + s.pcoh;
    if (n.coh > level_k[code]) n.count = s.count >= FdLockRun ? FdLockRun : s.count + 1;
    else n.count = 0;
    n.power = s.power + asr(yi * yi + yq * yq - s.power, 6);
    lead = msb(n.power);
    frac = n.power == 0 ? 0 : ((n.power <<< 4) >>> lead) - 16;
    n.gain = rsq[16*(lead%2)+frac];
    n.shift = lead / 2 + 3;
    err = sat(n.freq, 16);
    lock = n.count == FdLockRun;
  endtask

  // ---------------------------------------------------------------------------
  // Jump detector reference
  // ---------------------------------------------------------------------------
  typedef struct {
    longint x[6];
    longint u[6];
    longint mag,  turn, peak, up, valid, watch, hold, fill;
  } jump_model_t;

  function automatic jump_model_t jump_unpack(jump_state_t s);
    jump_model_t m;
    for (int i = 0; i < 6; i++) begin
      m.x[i] = longint'($signed(s.x[i]));
      m.u[i] = longint'(s.u[i]);
    end
    m.mag   = longint'(s.mag);
    m.turn  = longint'(s.turn);
    m.peak  = longint'(s.peak);
    m.up    = longint'(s.up);
    m.valid = longint'(s.valid);
    m.watch = longint'(s.watch);
    m.hold  = longint'(s.hold);
    m.fill  = longint'(s.fill);
    return m;
  endfunction

  function automatic jump_state_t jump_pack(jump_model_t m);
    jump_state_t s;
    for (int i = 0; i < JumpTaps; i++) begin
      s.x[i] = JumpW'(m.x[i]);
      s.u[i] = JumpEnergyW'(m.u[i]);
    end
    s.mag   = JumpMagW'(m.mag);
    s.turn  = JumpTurnW'(m.turn);
    s.peak  = JumpSumW'(m.peak);
    s.up    = m.up[0];
    s.valid = m.valid[0];
    s.watch = JumpWatchW'(m.watch);
    s.hold  = JumpHoldW'(m.hold);
    s.fill  = JumpFillW'(m.fill);
    return s;
  endfunction

  function automatic bit jump_same(jump_model_t a, jump_model_t b);
    for (int i = 0; i < 6; i++) if (a.x[i] != b.x[i] || a.u[i] != b.u[i]) return 0;
    return a.mag == b.mag && a.turn == b.turn && a.peak == b.peak && a.up == b.up
        && a.valid == b.valid && a.watch == b.watch && a.hold == b.hold && a.fill == b.fill;
  endfunction

  // Window factor K by constellation code, codes 5 to 7 as 4
  function automatic longint jump_factor(int qam);
    case (qam)
      0:       return 28;
      1, 2:    return 36;
      default: return 29;
    endcase
  endfunction

  function automatic longint jump_abs(longint v);
    return v < 0 ? -v : v;
  endfunction

  task automatic jump_model(input jump_model_t s, input longint pd, input longint err_i,
                            input longint err_q, input int qam, input bit clear, input bit hold,
                            output jump_model_t n, output bit jump, output bit dir,
                            output bit dir_valid);
    longint x, a, b, u, sum, limit;
    longint w[6], z[6];
    int first, second, newer, older;
    bit pair, up, over;
    jump = 0;
    dir = 0;
    dir_valid = 0;
    if (clear) begin
      n = '{default: 0};
      for (int i = 0; i < 6; i++) begin
        n.x[i] = 0;
        n.u[i] = 0;
      end
      return;
    end
    n = s;
    if (hold) return;

    x = rsat(pd, 2, 12);
    a = rsat(err_i, 2, 12);
    b = rsat(err_q, 2, 12);
    u = (a * a + b * b) >>> 4;

    // window of the new and the five newest stored symbols
    w[0] = u;
    z[0] = x;
    for (int i = 1; i < 6; i++) begin
      w[i] = s.u[i-1];
      z[i] = s.x[i-1];
    end
    sum = 0;
    for (int i = 0; i < 6; i++) sum += w[i];
    n.mag  = s.mag + asr(s.u[5] * 256 - s.mag, 8);
    n.turn = s.turn + asr(jump_abs(s.x[5]) * 256 - s.turn, 8);
    n.fill = s.fill + 1 > 1024 ? 1024 : s.fill + 1;
    over   = sum * 256 > jump_factor(qam) * n.mag && sum > 256;

    // turn pair on the two largest energies, lowest index first among equals
    first  = 0;
    for (int i = 1; i < 6; i++) if (w[i] > w[first]) first = i;
    second = first == 0 ? 1 : 0;
    for (int i = 0; i < 6; i++) if (i != first && w[i] > w[second]) second = i;
    newer = first < second ? first : second;
    older = first < second ? second : first;
    limit = 2 * n.turn;
    pair = older == newer + 1 && w[first] < 1024 && 3 * (w[first] + w[second]) > 2 * sum &&
        z[older] * z[newer] < 0 && jump_abs(z[older]) * 256 > limit &&
        jump_abs(z[newer]) * 256 > limit && (qam == 0 || qam == 2);
    up = pair && z[older] > 0;

    if (s.watch == 0 && s.hold == 0 && n.fill == 1024 && over) begin
      n.watch = 6;
      n.peak  = sum;
      n.up    = longint'(up);
      n.valid = longint'(pair);
    end else if (s.watch > 0) begin
      n.watch = s.watch - 1;
      if (sum > s.peak) begin
        n.peak  = sum;
        n.up    = longint'(up);
        n.valid = longint'(pair);
      end
    end
    jump = s.watch == 1;
    dir = jump && n.up != 0;
    dir_valid = jump && n.valid != 0;
    n.hold = jump ? 16 : (s.hold > 0 ? s.hold - 1 : 0);

    for (int i = 0; i < 6; i++) begin
      n.x[i] = z[i];
      n.u[i] = w[i];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sweep reference
  // ---------------------------------------------------------------------------
  typedef struct {
    bit skip[32];
    longint count, offset, pos;
    bit pass, good, seen;
  } sweep_model_t;


  function automatic sweep_model_t sweep_reset_model();
    sweep_model_t m;
    for (int p = 0; p < 32; p++) m.skip[p] = 0;
    m.count = 0;
    m.offset = 0;
    m.pos = 0;
    m.pass = 0;
    m.good = 0;
    m.seen = 0;
    return m;
  endfunction

  // Leaves the offset in cycles per symbol after the update in m
  task automatic sweep_model(inout sweep_model_t m, input sup_state_e state, input bit lock,
                             input bit hold, input cfg_sweep_t cfg, output bit advanced,
                             output bit expired);
    longint cand, next;
    bit advance;
    if (state == SUP_LOCKED) m.good = 1;
    if (state == SUP_ACQUIRE && !hold) begin
      if (lock) m.seen = 1;
      m.count = m.count + (lock ? 1 : 2);
      if (m.count > (longint'(1) <<< 22) - 1) m.count = (longint'(1) <<< 22) - 1;
    end
    expired  = state == SUP_ACQUIRE && cfg.dwell != 0 && m.count >= 32 * longint'(cfg.dwell);
    advance  = state == SUP_COLD || m.pass;
    advanced = advance;
    if (!advance) return;
    if (m.seen && !m.good) m.skip[m.pos] = 1;
    cand = (m.pos % 2 == 1) ? -m.offset : -m.offset + longint'(cfg.step);
    next = m.pos + 1;
    if (m.pos == 31 || (cand < 0 ? -cand : cand) > longint'(cfg.range)) begin
      next = 0;
      cand = 0;
    end
    m.pass = m.skip[next];
    m.skip[next] = 0;
    m.pos = next;
    m.offset = cand;
    m.count = 0;
    m.seen = 0;
    m.good = 0;
  endtask

endpackage
