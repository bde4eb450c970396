// =============================================================================
// tqm_agc_tb.sv : gain control testbench against a reference
// =============================================================================

module tqm_agc_tb;

  import tqm_pkg::*;
  import tqm_agc_pkg::*;

  // ---------------------------------------------------------------------------
  // Run length and stimulus settings
  // ---------------------------------------------------------------------------
  localparam int Channels = 14;
  localparam int RunSlots = 160000;
  localparam int Ring = 64;

  localparam longint RqTable[5] = '{52429, 26214, 12483, 6394, 3084};
  localparam longint G0Table[5] = '{262144, 370688, 537344, 750592, 1080832};
  localparam longint GainTop = (longint'(1) << 24) - 1;
  localparam longint CorrTop = (longint'(1) << 31) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tqm_slot_if slot ();
  tqm_seg_if #(.Width(AgcCtxW)) seg ();
  tqm_pair_if interp ();
  tqm_pair_if mf ();
  tqm_pair_if scaled ();
  tqm_gate_if gate ();
  tqm_met_if met ();

  tqm_agc u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot.dst),
      .seg   (seg.unit),
      .interp(interp.dst),
      .mf    (mf.dst),
      .scaled(scaled.src),
      .gate  (gate.src),
      .met   (met.agc)
  );

  // ---------------------------------------------------------------------------
  // Reference context and slot record
  // ---------------------------------------------------------------------------
  typedef struct {
    longint gain;
    longint pshort;
    longint plong;
    longint armed;
    longint prev_on_i;
    longint prev_on_q;
    longint corr_i;
    longint corr_q;
  } ref_ctx_t;

  typedef struct {
    bit       live;
    int       ch;
    bit       init;
    bit       freeze_in;
    bit       reseed;
    int       code;
    int       imp_shift;
    int       agc_shift;
    pair_t    interp;
    pair_t    mf;
    // expected results
    gate_t    gate;
    pair_t    scaled;
    ref_ctx_t next;
    int       power;
  } rec_t;

  rec_t                   recs     [    Ring];
  ref_ctx_t               ctx      [Channels];
  bit                     ctx_valid[Channels];
  int                     code     [Channels];
  int                     agc_shift[Channels];
  real                    phase    [Channels];
  real                    offset   [Channels];
  real                    level    [Channels];
  real                    mid_skew [Channels];
  int                     sat_step [Channels];
  pair_t                  sat_pair [Channels];
  int                     burst    [Channels];
  int                     dropout  [Channels];
  logic     [AgcCtxW-1:0] store    [Channels];

  longint                 cyc;
  int                     errors;
  int                     issued;
  int                     next_ch;
  int                     hits     [string];

  // ---------------------------------------------------------------------------
  // Operators of the specification
  // ---------------------------------------------------------------------------
  function automatic longint asr(longint x, int s);
    return x >>> s;
  endfunction

  function automatic longint rnd(longint x, int s);
    return (s == 0) ? x : (x + (longint'(1) << (s - 1))) >>> s;
  endfunction

  function automatic longint sat(longint x, int w);
    longint top = (longint'(1) << (w - 1)) - 1;
    return (x > top) ? top : (x < -top - 1) ? -top - 1 : x;
  endfunction

  function automatic longint mag2(longint i, longint q);
    return i * i + q * q;
  endfunction

  function automatic int lead(longint x);
    int k = 0;
    for (int b = 0; b < 40; b++) if (x[b]) k = b;
    return k;
  endfunction

  function automatic void count_hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // c = m conj(o') - o conj(m), limited to 32 bits
  function automatic void corr_limited(pair_t pair, longint prev_i, longint prev_q,
                                       output longint r_i, output longint r_q);
    longint on_i, on_q, mid_i, mid_q;
    on_i  = pair.on.i;
    on_q  = pair.on.q;
    mid_i = pair.mid.i;
    mid_q = pair.mid.q;
    r_i   = sat(mid_i * prev_i + mid_q * prev_q - on_i * mid_i - on_q * mid_q, 32);
    r_q   = sat(mid_q * prev_i - mid_i * prev_q - on_q * mid_i + on_i * mid_q, 32);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of one slot
  // ---------------------------------------------------------------------------
  function automatic void reference(ref rec_t r);
    ref_ctx_t c;
    ref_ctx_t n;
    longint p, q, g, pa, pn, e, step, gain;
    longint on_i, on_q, mid_i, mid_q, c_i, c_q, r_i, r_q, d_i, d_q;
    longint y     [4];
    longint f     [4];
    bit     armed;

    if (r.init) c = '{G0Table[r.code], 0, 0, 0, 0, 0, 0, 0};
    else c = ctx[r.ch];

    // power detection and gate
    p = mag2(r.interp.on.i, r.interp.on.q);
    q = mag2(r.interp.mid.i, r.interp.mid.q);
    q = q > p ? q : p;
    n.pshort = c.pshort + asr(p - c.pshort, 2);
    armed = c.armed == 1024;
    r.gate.impulse = armed && !r.reseed &&
        (n.pshort > (c.plong << r.imp_shift) || q > (c.plong << r.imp_shift));
    r.gate.loss = armed && 16 * n.pshort < c.plong;
    r.gate.freeze = r.freeze_in || r.gate.impulse;
    if (r.gate.impulse && n.pshort <= (c.plong << r.imp_shift))
      count_hit("impulse on the pair alone");
    if (r.reseed) n.plong = n.pshort;
    else if (r.gate.freeze) n.plong = c.plong;
    else n.plong = c.plong + asr(p - c.plong, 8);
    n.armed = (c.armed + 1 > 1024) ? 1024 : c.armed + 1;

    // band-edge correlation, c = m conj(o') - o conj(m)
    on_i = r.interp.on.i;
    on_q = r.interp.on.q;
    mid_i = r.interp.mid.i;
    mid_q = r.interp.mid.q;
    c_i = mid_i * c.prev_on_i + mid_q * c.prev_on_q - on_i * mid_i - on_q * mid_q;
    c_q = mid_q * c.prev_on_i - mid_i * c.prev_on_q - on_q * mid_i + on_i * mid_q;
    r_i = sat(c_i, 32);
    r_q = sat(c_q, 32);
    d_i = r_i - c.corr_i;
    d_q = r_q - c.corr_q;
    if (!r.gate.freeze) begin
      if (c_i > CorrTop || c_q > CorrTop) count_hit("corr limited at the top");
      if (c_i < -CorrTop - 1 || c_q < -CorrTop - 1) count_hit("corr limited at the bottom");
      if ((d_i > 0 && d_i % 256 == 128) || (d_q > 0 && d_q % 256 == 128))
        count_hit("corr step half-way above");
      if ((d_i < 0 && d_i % 256 == -128) || (d_q < 0 && d_q % 256 == -128))
        count_hit("corr step half-way below");
    end
    if (r.gate.freeze && (rnd(
            d_i, 8
        ) != 0 || rnd(
            d_q, 8
        ) != 0) && (on_i != c.prev_on_i || on_q != c.prev_on_q))
      count_hit("corr held while prev_on moves");
    n.corr_i    = r.gate.freeze ? c.corr_i : c.corr_i + rnd(d_i, 8);
    n.corr_q    = r.gate.freeze ? c.corr_q : c.corr_q + rnd(d_q, 8);
    n.prev_on_i = on_i;
    n.prev_on_q = on_q;

    // scaling by the gain read from the context
    g           = c.gain >>> 8;
    f           = '{r.mf.mid.i, r.mf.mid.q, r.mf.on.i, r.mf.on.q};
    foreach (f[k]) y[k] = sat(rnd(g * f[k], 10), 16);
    r.scaled.mid.i = 16'(y[0]);
    r.scaled.mid.q = 16'(y[1]);
    r.scaled.on.i  = 16'(y[2]);
    r.scaled.on.q  = 16'(y[3]);

    // gain update from the on-time output power
    pa   = mag2(y[2], y[3]);
    pn   = rnd(pa, 12);
    pn   = (pn > 65535) ? 65535 : pn;
    e    = sat(rnd(pn * RqTable[r.code], 14) - 2048, 16);
    step = rnd(g * e, r.agc_shift + 3);
    gain = c.gain - step;
    if (!r.gate.freeze) begin
      if (step >= (1 << 24) || step < -(1 << 24)) count_hit("gain step beyond 2^24");
      if (gain < 256) count_hit("gain at minimum");
      if (gain > GainTop) count_hit("gain at maximum");
    end
    gain   = (gain < 256) ? 256 : (gain > GainTop) ? GainTop : gain;
    n.gain = r.gate.freeze ? c.gain : gain;

    // power report of Pl'
    if (n.plong == 0) r.power = 0;
    else r.power = 2048 * lead(n.plong) + int'((n.plong << 11) >> lead(n.plong)) - 2048;

    r.next = n;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and issue of one slot
  // ---------------------------------------------------------------------------
  function automatic real uniform(real low, real high);
    int unsigned step;
    step = $urandom_range(0, 10000);
    return low + (high - low) * real'(step) / 10000.0;
  endfunction

  function automatic logic signed [DataW-1:0] clip(real x);
    if (x > 32767.0) return 16'sh7FFF;
    if (x < -32768.0) return 16'sh8000;
    return DataW'($rtoi(x));
  endfunction

  function automatic logic signed [DataW-1:0] large_side();
    int magnitude;
    magnitude = $urandom_range(24000, 32767);
    return DataW'($urandom_range(0, 1) ? -magnitude : magnitude);
  endfunction

  // z j^turns
  function automatic cplx_t quarter(cplx_t z, int turns);
    cplx_t w;
    w = z;
    for (int k = 0; k < turns % 4; k++) w = '{q: w.i, i: -w.q};
    return w;
  endfunction

  function automatic rec_t issue(int ch);
    rec_t r;
    real  amp;
    real  noise;

    r.live = 1;
    r.ch   = ch;
    r.init = !ctx_valid[ch] || $urandom_range(0, 4999) == 0;
    if (r.init) begin
      code[ch] = $urandom_range(0, 4);
      // Small shifts drive the gain to both limits
      agc_shift[ch] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 5) : $urandom_range(6, 10);
      offset[ch] = ($urandom_range(0, 3) == 0) ? 0.0 : uniform(-0.25, 0.25);
      level[ch] = 200.0 + $urandom_range(0, 8000);
      // A mid sample off the half-way phase of the tone leaves a correlation
      // that turns with the offset
      mid_skew[ch] = ($urandom_range(0, 3) == 0) ? 0.0 : uniform(-1.5, 1.5);
      sat_step[ch] = 0;
      count_hit("init");
    end
    ctx_valid[ch] = 1;
    r.code        = code[ch];
    r.imp_shift   = 3;
    r.agc_shift   = agc_shift[ch];
    r.reseed      = $urandom_range(0, 199) == 0;
    r.freeze_in   = !r.reseed && $urandom_range(0, 19) == 0;

    // a tone at the channel's offset, with noise, bursts and full-scale slots
    if (burst[ch] == 0 && $urandom_range(0, 499) == 0) burst[ch] = $urandom_range(1, 12);
    amp   = level[ch] * ((burst[ch] > 0) ? 20.0 : 1.0);
    noise = level[ch] / 8.0;
    if (burst[ch] > 0) burst[ch]--;
    // Long dropouts under a fast gain loop drive the gain to its maximum
    if (dropout[ch] == 0 && $urandom_range(0, 1999) == 0)
      dropout[ch] = (agc_shift[ch] <= 5) ? $urandom_range(5, 120) : $urandom_range(5, 30);
    if (dropout[ch] > 0) begin
      amp   = 0.0;
      noise = 0.0;
      dropout[ch]--;
    end
    phase[ch] = phase[ch] + 6.283185307 * offset[ch];
    r.interp.on.i = clip(amp * $cos(phase[ch]) + noise * uniform(-1.0, 1.0));
    r.interp.on.q = clip(amp * $sin(phase[ch]) + noise * uniform(-1.0, 1.0));
    r.interp.mid.i = clip(amp * $cos(phase[ch] - 3.14159265 * offset[ch] + mid_skew[ch]));
    r.interp.mid.q = clip(amp * $sin(phase[ch] - 3.14159265 * offset[ch] + mid_skew[ch]));
    if ($urandom_range(0, 999) == 0) begin
      r.interp.on.i  = 16'sh7FFF;
      r.interp.on.q  = 16'sh7FFF;
      r.interp.mid.i = 16'sh7FFF;
      r.interp.mid.q = 16'sh8000;
    end
    r.mf = pair_t'({$urandom, $urandom});
    if (amp == 0.0 || $urandom_range(0, 1)) begin
      r.mf.on.i  = 16'(r.interp.on.i >>> 2);
      r.mf.on.q  = 16'(r.interp.on.q >>> 2);
      r.mf.mid.i = 16'(r.interp.mid.i >>> 2);
      r.mf.mid.q = 16'(r.interp.mid.q >>> 2);
    end

    if (sat_step[ch] == 0 && !r.init && ctx[ch].armed < 1000 && $urandom_range(0, 99) == 0)
      sat_step[ch] = 1;

    // Power exactly on the impulse threshold, which raises no impulse
    if (sat_step[ch] == 0 && !r.init && !r.reseed && issued % 307 == 0) begin
      agc_ctx_t stored;
      longint   side;
      side           = 64 + 4 * longint'(issued % 397);
      r.interp.on.i  = DataW'(side);
      r.interp.on.q  = DataW'(side);
      r.interp.mid   = r.interp.on;
      ctx[ch].plong  = (2 * side * side) >> r.imp_shift;
      ctx[ch].pshort = ctx[ch].plong;
      ctx[ch].armed  = 1024;
      stored         = agc_ctx_t'(store[ch]);
      stored.plong   = PowW'(ctx[ch].plong);
      stored.pshort  = PowW'(ctx[ch].pshort);
      stored.armed   = ArmW'(ctx[ch].armed);
      store[ch]      = stored;
      count_hit("power on the threshold");
    end

    // A large pair, then m = o' j^t and o = o' j^(2t + 2), so that
    // c = 2 j^t |o'|^2 lies on one axis beyond 2^31 and is limited. Both
    // symbols come before impulse detection is armed, so that neither is
    // frozen.
    if (sat_step[ch] == 1) begin
      r.interp.on.i  = large_side();
      r.interp.on.q  = large_side();
      r.interp.mid.i = large_side();
      r.interp.mid.q = large_side();
      r.freeze_in    = 1'b0;
      sat_pair[ch]   = r.interp;
      sat_step[ch]   = 2;
    end else if (sat_step[ch] == 2) begin
      int turns;
      turns        = $urandom_range(0, 3);
      r.interp.mid = quarter(sat_pair[ch].on, turns);
      r.interp.on  = quarter(sat_pair[ch].on, 2 * turns + 2);
      r.freeze_in  = 1'b0;
      sat_step[ch] = 0;
    end

    // Q set so that r - Q lies on a half-way point of the rounding, above or
    // below 0, in one component or both
    if (!r.init && issued % 113 == 7) begin
      agc_ctx_t stored;
      longint r_i, r_q, d_i, d_q;
      corr_limited(r.interp, ctx[ch].prev_on_i, ctx[ch].prev_on_q, r_i, r_q);
      d_i = 256 * longint'($urandom_range(0, 1 << ($urandom_range(0, 20)))) + 128;
      d_q = 256 * longint'($urandom_range(0, 1 << ($urandom_range(0, 20)))) + 128;
      if ($urandom_range(0, 1)) d_i = -d_i;
      if ($urandom_range(0, 1)) d_q = -d_q;
      if ($urandom_range(0, 2) == 0) d_q = $urandom_range(0, 255);
      if (r_i - d_i > CorrTop || r_i - d_i < -CorrTop - 1) d_i = -d_i;
      if (r_q - d_q > CorrTop || r_q - d_q < -CorrTop - 1) d_q = -d_q;
      ctx[ch].corr_i = r_i - d_i;
      ctx[ch].corr_q = r_q - d_q;
      stored         = agc_ctx_t'(store[ch]);
      stored.corr    = '{q: CorrW'(ctx[ch].corr_q), i: CorrW'(ctx[ch].corr_i)};
      store[ch]      = stored;
      count_hit("corr set for a half-way step");
    end

    reference(r);
    ctx[ch] = r.next;

    if (r.gate.impulse) count_hit("impulse");
    if (r.gate.loss) count_hit("loss");
    if (r.reseed && r.next.armed == 1024) count_hit("reseed armed");
    if (r.gate.freeze) count_hit("frozen");
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check_write(rec_t r);
    agc_ctx_t got;
    got = agc_ctx_t'(seg.wr_data);
    if (got.gain !== GainAccW'(r.next.gain) || got.pshort !== PowW'(r.next.pshort) ||
        got.plong !== PowW'(r.next.plong) || got.armed !== ArmW'(r.next.armed)) begin
      errors++;
      $error("ch %0d: context gain %0d ps %0d pl %0d armed %0d, expected %0d %0d %0d %0d", r.ch,
             got.gain, got.pshort, got.plong, got.armed, r.next.gain, r.next.pshort, r.next.plong,
             r.next.armed);
    end
    if (got.prev_on !== r.interp.on || got.corr.i !== CorrW'(r.next.corr_i) ||
        got.corr.q !== CorrW'(r.next.corr_q)) begin
      errors++;
      $error("ch %0d: context prev_on %h corr %0d %0d, expected %h %0d %0d", r.ch, got.prev_on,
             got.corr.i, got.corr.q, r.interp.on, r.next.corr_i, r.next.corr_q);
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
      r = rec_at(cyc - TGate);
      if (gate.valid !== r.live) begin
        errors++;
        $error("gate.valid %b at cycle %0d", gate.valid, cyc);
      end
      if (r.live && gate.gate !== r.gate) begin
        errors++;
        $error("ch %0d: gate %b, expected %b", r.ch, gate.gate, r.gate);
      end

      r = rec_at(cyc - TAgcOut);
      if (scaled.valid !== r.live) begin
        errors++;
        $error("scaled.valid %b at cycle %0d", scaled.valid, cyc);
      end
      if (r.live && scaled.pair !== r.scaled) begin
        errors++;
        $error("ch %0d: scaled %h, expected %h", r.ch, scaled.pair, r.scaled);
      end

      r = rec_at(cyc - TAgcWr);
      if (seg.wr_valid !== r.live) begin
        errors++;
        $error("seg.wr_valid %b at cycle %0d", seg.wr_valid, cyc);
      end
      if (r.live) begin
        check_write(r);
        store[r.ch] = seg.wr_data;
      end

      r = rec_at(cyc - TMet);
      if (r.live && (met.power !== LogW'(r.power) || met.band_corr.i !== CorrW'(r.next.corr_i) ||
                     met.band_corr.q !== CorrW'(r.next.corr_q))) begin
        errors++;
        $error("ch %0d: power %0d corr %0d %0d, expected %0d %0d %0d", r.ch, met.power,
               met.band_corr.i, met.band_corr.q, r.power, r.next.corr_i, r.next.corr_q);
      end

      // inputs of the next cycle
      now = cyc + 1;
      recs[now%Ring].live = 0;
      if (now % SlotCycles == 0 && issued < RunSlots && $urandom_range(0, 7) != 0) begin
        recs[now%Ring] = issue(next_ch);
        next_ch        = (next_ch + 1) % Channels;
        issued++;
      end

      r = rec_at(now);
      slot.valid <= r.live;
      slot.slot  <= '0;
      if (r.live) begin
        slot_t d;
        d                      = '0;
        d.ch                   = ChW'(r.ch);
        d.init                 = r.init;
        d.mode.freeze          = r.freeze_in;
        d.mode.reseed          = r.reseed;
        d.cfg.mode.qam         = qam_e'(r.code);
        d.cfg.freeze.imp_shift = 4'(r.imp_shift);
        d.cfg.adapt.agc_shift  = 4'(r.agc_shift);
        slot.slot <= d;
      end

      r = rec_at(now - (TAgcRd + 1));
      seg.rd_valid <= r.live;
      seg.rd_data  <= r.live ? store[r.ch] : 'x;

      r = rec_at(now - TInterp);
      interp.valid <= r.live;
      interp.pair  <= r.live ? r.interp : pair_t'('x);

      r = rec_at(now - TMf);
      mf.valid <= r.live;
      mf.pair <= r.live ? r.mf : pair_t'('x);

      cyc <= now;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam int NumRequired = 16;

  string required[NumRequired] = '{
      "init",
      "impulse",
      "impulse on the pair alone",
      "power on the threshold",
      "loss",
      "reseed armed",
      "frozen",
      "corr limited at the top",
      "corr limited at the bottom",
      "corr set for a half-way step",
      "corr step half-way above",
      "corr step half-way below",
      "corr held while prev_on moves",
      "gain step beyond 2^24",
      "gain at minimum",
      "gain at maximum"
  };

  initial begin
    rst_n   = 1'b0;
    issued  = 0;
    next_ch = 0;
    errors  = 0;
    for (int ch = 0; ch < Channels; ch++) begin
      ctx_valid[ch] = 0;
      phase[ch]     = 0.0;
      burst[ch]     = 0;
      dropout[ch]   = 0;
      sat_step[ch]  = 0;
    end
    foreach (recs[k]) recs[k].live = 0;
    slot.valid   = 1'b0;
    interp.valid = 1'b0;
    mf.valid     = 1'b0;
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
