// =============================================================================
// tqm_tim_tb.sv : timing recovery unit testbench
// =============================================================================

module tqm_tim_tb;

  import tqm_pkg::*;
  import tqm_tim_pkg::*;
  import tqm_mf_rom_pkg::*;

  localparam int NumIssues = 4000;
  localparam int MaxErrors = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  tqm_slot_if slot ();
  tqm_seg_if #(.Width(TimCtxW)) seg ();
  tqm_seg_if #(.Width(TimLineW)) seg_line ();
  tqm_win_if win ();
  tqm_mixwin_if mixwin ();
  tqm_pair_if interp ();
  tqm_pair_if mf ();
  tqm_pair_if scaled ();
  tqm_gate_if gate ();
  tqm_need_if need ();
  tqm_met_if met ();
  tqm_csr_if csr ();

  tqm_tim dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .seg     (seg),
      .seg_line(seg_line),
      .win     (win),
      .mixwin  (mixwin),
      .interp  (interp),
      .mf      (mf),
      .scaled  (scaled),
      .gate    (gate),
      .need    (need),
      .met     (met),
      .csr     (csr)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  function automatic longint asr(longint x, int s);
    return x >>> s;
  endfunction

  function automatic longint rnd(longint x, int s);
    return (s == 0) ? x : (x + (64'sd1 <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat(longint x, int w);
    longint high = (64'sd1 <<< (w - 1)) - 1;
    longint low = -(64'sd1 <<< (w - 1));
    return (x > high) ? high : ((x < low) ? low : x);
  endfunction

  function automatic longint comp(cplx_t a, int c);
    return (c == 0) ? longint'(a.i) : longint'(a.q);
  endfunction

  function automatic cplx_t make_cplx(longint i, longint q);
    cplx_t a;
    a.i = DataW'(i);
    a.q = DataW'(q);
    return a;
  endfunction

  // Cubic interpolant, six times scaled
  function automatic cplx_t farrow_ref(mix_t [3:0] w, longint mu);
    longint x[4], c3, c2, c1, c0, h2, h1, z[2];
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < 4; k++) begin
        x[k] = (c == 0) ? longint'(w[k].i) : longint'(w[k].q);
      end
      c3   = -x[0] + 3 * x[1] - 3 * x[2] + x[3];
      c2   = 3 * x[0] - 6 * x[1] + 3 * x[2];
      c1   = -2 * x[0] - 3 * x[1] + 6 * x[2] - x[3];
      c0   = 6 * x[1];
      h2   = asr(c3 * mu, 16) + c2;
      h1   = asr(h2 * mu, 16) + c1;
      z[c] = sat(asr(h1 * mu, 16) + c0, 16);
    end
    return make_cplx(z[0], z[1]);
  endfunction

  // Folded matched filter, u newest first
  function automatic cplx_t mf_ref(cplx_t u[MfTaps], longint h[MfUnique]);
    longint acc[2];
    for (int c = 0; c < 2; c++) begin
      acc[c] = 0;
      for (int k = 0; k < MfUnique; k++) begin
        acc[c] += h[k] * (comp(u[k], c) + comp(u[MfTaps-1-k], c));
      end
      acc[c] = sat(rnd(acc[c], 15), 16);
    end
    return make_cplx(acc[0], acc[1]);
  endfunction

  // ---------------------------------------------------------------------------
  // Synthetic mixed samples
  // ---------------------------------------------------------------------------
  int unsigned amp_shift   [NumCh];
  longint      sample_seed;

  function automatic longint hash(longint x);
    longint unsigned v = longint'(x);
    v = (v ^ (v >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    v = (v ^ (v >> 27)) * 64'h94D0_49BB_1331_11EB;
    return longint'(v ^ (v >> 31));
  endfunction

  function automatic mix_t sample (int ch, longint index);
    longint r = hash(sample_seed + index * 64 + longint'(ch));
    mix_t   s;
    s.i = MixW'($signed(r[MixW-1:0]) >>> amp_shift[ch]);
    s.q = MixW'($signed(r[32+:MixW]) >>> amp_shift[ch]);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot records
  // ---------------------------------------------------------------------------
  typedef struct {
    int                 issue;
    int                 ch;
    logic               freeze;
    longint             base;
    logic [WinOffW-1:0] off_mid;
    logic [WinOffW-1:0] off_on;
    logic [WinOffW-1:0] off_mid_seen;
    logic [WinOffW-1:0] off_on_seen;
    cplx_t              z_mid;
    cplx_t              z_on;
    cplx_t              f_mid;
    cplx_t              f_on;
    pair_t              mf_seen;
    logic [NeedW-1:0]   consumed;
    logic [NeedW-1:0]   need;
    tim_ctx_t           ctx_out;
    line_t              line_out;
    logic [31:0]        tim_freq;
  } rec_t;

  rec_t     recs   [    $];
  tim_ctx_t store  [NumCh];
  line_t    lines  [NumCh];
  longint   base   [NumCh];
  int       now;
  int       errors;
  int       checks;
  int       issued;
  int count_init, count_freeze, count_clamp, count_err_sat;

  // Reference of one slot, from the context the store holds at issue
  function automatic rec_t reference(int ch, slot_t s, logic freeze, int issue);
    rec_t     r;
    tim_ctx_t ctx;
    line_t    line;
    longint p, step, pos_mid, pos_on, mu_mid, mu_on, integ, step_next, corr, prop, raw, e;
    int kp, ki;
    longint h[MfUnique], d[2];
    mix_t [3:0] win_mid, win_on;
    cplx_t u_mid[MfTaps], u_on[MfTaps];

    ctx  = store[ch];
    line = lines[ch];
    if (s.init) begin
      ctx = '0;
      line = '0;
      ctx.step = s.cfg.tim_step;
    end

    r.issue = issue;
    r.ch = ch;
    r.freeze = freeze;
    r.base = base[ch];

    // positions and windows
    p = longint'(ctx.frac);
    step = longint'(ctx.step);
    pos_mid = p + step;
    pos_on = pos_mid + step;
    r.off_mid = WinOffW'((pos_mid >> 24) - 1);
    r.off_on = WinOffW'((pos_on >> 24) - 1);
    mu_mid = (pos_mid >> 8) & 64'hFFFF;
    mu_on = (pos_on >> 8) & 64'hFFFF;
    for (int k = 0; k < 4; k++) begin
      win_mid[k] = sample (ch, r.base + longint'(r.off_mid) + longint'(k));
      win_on[k]  = sample (ch, r.base + longint'(r.off_on) + longint'(k));
    end

    // interpolator and matched filter
    r.z_mid = farrow_ref(win_mid, mu_mid);
    r.z_on  = farrow_ref(win_on, mu_on);
    for (int k = 0; k < MfUnique; k++) begin
      h[k] = longint'($signed(csr.mf_coef[s.cfg.mode.mf_bank][k]));
    end
    u_mid[0] = r.z_mid;
    u_on[0]  = r.z_on;
    u_on[1]  = r.z_mid;
    for (int k = 1; k < MfTaps; k++) begin
      u_mid[k] = line[k-1];
    end
    for (int k = 2; k < MfTaps; k++) begin
      u_on[k] = line[k-2];
    end
    r.f_mid = mf_ref(u_mid, h);
    r.f_on  = mf_ref(u_on, h);

    // detector, identity AGC
    for (int c = 0; c < 2; c++) begin
      d[c] = asr(comp(ctx.prev, c) - comp(r.f_on, c), 1);
    end
    raw = d[0] * comp(r.f_mid, 0) + d[1] * comp(r.f_mid, 1);
    e   = sat(asr(raw, 14), 16);
    if (e == 32767 || e == -32768) count_err_sat++;

    // loop
    integ = longint'(ctx.integ);
    prop  = 0;
    if (s.mode.state == SUP_LOCKED) begin
      kp = int'(s.cfg.tim_gain.kp_lock_shift);
      ki = int'(s.cfg.tim_gain.ki_lock_shift);
    end else begin
      kp = int'(s.cfg.tim_gain.kp_shift);
      ki = int'(s.cfg.tim_gain.ki_shift);
    end
    if (!freeze) begin
      integ = sat(integ + sat(asr(e * (64'sd1 <<< 24), ki), 32), 32);
      prop  = asr(e * (64'sd1 <<< 16), kp);
    end
    corr = sat(asr(integ, 8) + prop, 32);
    step_next = longint'(s.cfg.tim_step) + corr;
    if (step_next < longint'(StepMin)) begin
      step_next = longint'(StepMin);
      count_clamp++;
    end
    if (step_next > longint'(StepMax)) begin
      step_next = longint'(StepMax);
      count_clamp++;
    end

    // accounting and write-back
    r.consumed = NeedW'(pos_on >> 24);
    r.ctx_out.frac = FracW'(pos_on);
    r.need = NeedW'(((longint'(r.ctx_out.frac) + 2 * step_next) >> 24) + 3);
    r.ctx_out.step = PosW'(step_next);
    r.ctx_out.integ = IntegW'(integ);
    r.ctx_out.prev = r.f_on;
    r.line_out[0] = r.z_on;
    r.line_out[1] = r.z_mid;
    for (int k = 2; k < LineLen; k++) begin
      r.line_out[k] = line[k-2];
    end
    r.tim_freq = 32'(integ);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Random configuration and start state
  // ---------------------------------------------------------------------------
  function automatic slot_t random_slot(int ch);
    slot_t s = '0;
    s.ch = ChW'(ch);
    s.init = ($urandom_range(9) == 0);
    s.cfg.tim_step = $urandom_range(32'h0A00_0000, 32'h0140_0000);
    s.cfg.mode.mf_bank = 2'($urandom_range(3));
    s.mode.state = ($urandom_range(1) == 0) ? SUP_LOCKED : SUP_TRACK;
    if ($urandom_range(3) == 0) begin
      s.cfg.tim_gain.kp_shift = 5'($urandom_range(31));
      s.cfg.tim_gain.ki_shift = 5'($urandom_range(31));
      s.cfg.tim_gain.kp_lock_shift = 5'($urandom_range(31));
      s.cfg.tim_gain.ki_lock_shift = 5'($urandom_range(31));
    end else begin
      s.cfg.tim_gain.kp_shift = 5'($urandom_range(12, 2));
      s.cfg.tim_gain.ki_shift = 5'($urandom_range(24, 14));
      s.cfg.tim_gain.kp_lock_shift = 5'($urandom_range(14, 4));
      s.cfg.tim_gain.ki_lock_shift = 5'($urandom_range(28, 16));
    end
    return s;
  endfunction

  function automatic tim_ctx_t random_ctx();
    tim_ctx_t c;
    c.frac  = FracW'($urandom);
    c.step  = $urandom_range(StepMax, StepMin);
    c.integ = $urandom;
    c.prev  = $urandom;
    return c;
  endfunction

  function automatic line_t random_line();
    line_t l;
    for (int k = 0; k < LineLen; k++) begin
      l[k] = $urandom;
    end
    return l;
  endfunction

  function automatic void check(logic ok, string what, int issue, string detail);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= MaxErrors) begin
        $error("slot issued at %0d: %s mismatch, %s", issue, what, detail);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks, one pass per clock edge
  // ---------------------------------------------------------------------------
  int next_ch;

  initial begin
    slot.valid = 1'b0;
    slot.slot = '0;
    seg.rd_valid = 1'b0;
    seg.rd_data = '0;
    seg_line.rd_valid = 1'b0;
    seg_line.rd_data = '0;
    mixwin.valid = 1'b0;
    mixwin.smp = '0;
    scaled.valid = 1'b0;
    scaled.pair = '0;
    gate.valid = 1'b0;
    gate.gate = '0;

    sample_seed = longint'($urandom) << 20;
    for (int b = 0; b < MfBanks; b++) begin
      for (int k = 0; k < MfUnique; k++) begin
        csr.mf_coef[b][k] = (b < 2) ? MfCoefReset[b][k] : MfCoefW'($urandom);
      end
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      store[ch] = random_ctx();
      lines[ch] = random_line();
      base[ch] = 0;
      amp_shift[ch] = $urandom_range(3);
    end

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // outputs of cycle now
      foreach (recs[n]) begin
        automatic int age = now - recs[n].issue;
        case (age)
          TWinMid: recs[n].off_mid_seen = win.req_off;
          TWinOn:  recs[n].off_on_seen = win.req_off;
          default: ;
        endcase
        if (age == TWinMid) begin
          check(win.req_valid && win.req_off == recs[n].off_mid, "mid window offset", recs[n].issue,
                $sformatf("%0d expected %0d", win.req_off, recs[n].off_mid));
        end
        if (age == TWinOn) begin
          check(win.req_valid && win.req_off == recs[n].off_on, "on-time window offset",
                recs[n].issue, $sformatf("%0d expected %0d", win.req_off, recs[n].off_on));
        end
        if (age == TInterp) begin
          check(interp.valid && interp.pair.mid == recs[n].z_mid && interp.pair.on == recs[n].z_on,
                "interpolator", recs[n].issue, $sformatf(
                "%h expected %h", interp.pair, {recs[n].z_on, recs[n].z_mid}));
        end
        if (age == TMf) begin
          recs[n].mf_seen = mf.pair;
          check(mf.valid && mf.pair.mid == recs[n].f_mid && mf.pair.on == recs[n].f_on,
                "matched filter", recs[n].issue, $sformatf(
                "%h expected %h", mf.pair, {recs[n].f_on, recs[n].f_mid}));
        end
        if (age == TNeed) begin
          check(need.valid && need.consumed == recs[n].consumed && need.need == recs[n].need,
                "need", recs[n].issue, $sformatf(
                "consumed %0d need %0d expected %0d %0d",
                need.consumed,
                need.need,
                recs[n].consumed,
                recs[n].need
                ));
        end
        if (age == TTimWr) begin
          check(seg.wr_valid && seg.wr_data == recs[n].ctx_out, "context write", recs[n].issue,
                $sformatf(
                "frac %h step %h integ %h, expected %h %h %h",
                seg.wr_data[23:0],
                seg.wr_data[55:24],
                seg.wr_data[87:56],
                recs[n].ctx_out.frac,
                recs[n].ctx_out.step,
                recs[n].ctx_out.integ
                ));
          store[recs[n].ch] = seg.wr_data;
        end
        if (age == TLineWr) begin
          check(seg_line.wr_valid && seg_line.wr_data == recs[n].line_out, "line write",
                recs[n].issue, $sformatf("%h expected %h", seg_line.wr_data, recs[n].line_out));
          lines[recs[n].ch] = seg_line.wr_data;
        end
        if (age == TMet) begin
          check(met.tim_freq == recs[n].tim_freq, "tim_freq", recs[n].issue, $sformatf(
                "%h expected %h", met.tim_freq, recs[n].tim_freq));
        end
      end
      while (recs.size() > 0 && now - recs[0].issue >= TMet) begin
        void'(recs.pop_front());
      end

      // inputs of cycle now + 1
      now++;
      slot.valid <= 1'b0;
      seg.rd_valid <= 1'b0;
      seg.rd_data <= 'x;
      seg_line.rd_valid <= 1'b0;
      seg_line.rd_data <= 'x;
      mixwin.valid <= 1'b0;
      gate.valid <= 1'b0;
      scaled.valid <= 1'b0;

      if (now % SlotCycles == 0 && issued < NumIssues && $urandom_range(6) != 0) begin
        automatic slot_t s = random_slot(next_ch);
        automatic logic  freeze = ($urandom_range(4) == 0);
        automatic rec_t  r = reference(next_ch, s, freeze, now);
        recs.push_back(r);
        base[next_ch] += longint'(r.consumed);
        slot.valid <= 1'b1;
        slot.slot  <= s;
        issued++;
        count_init += int'(s.init);
        count_freeze += int'(freeze);
        next_ch = (next_ch + 1) % NumCh;
      end

      foreach (recs[n]) begin
        automatic int age = now - recs[n].issue;
        if (age == TTimRd + 1) begin
          seg.rd_valid <= 1'b1;
          seg.rd_data  <= store[recs[n].ch];
        end
        if (age == TLineRd + 1) begin
          seg_line.rd_valid <= 1'b1;
          seg_line.rd_data  <= lines[recs[n].ch];
        end
        if (age == TMixMid || age == TMixOn) begin
          automatic mix_t [3:0] w;
          automatic logic [WinOffW-1:0] off;
          off = (age == TMixMid) ? recs[n].off_mid_seen : recs[n].off_on_seen;
          for (int k = 0; k < 4; k++) begin
            w[k] = sample (recs[n].ch, recs[n].base + longint'(off) + longint'(k));
          end
          mixwin.valid <= 1'b1;
          mixwin.smp   <= w;
        end
        if (age == TGate) begin
          gate.valid <= 1'b1;
          gate.gate  <= '{freeze: recs[n].freeze, impulse: 1'b0, loss: 1'b0};
        end
        if (age == TAgcOut) begin
          scaled.valid <= 1'b1;
          scaled.pair  <= recs[n].mf_seen;
        end
      end

      if (issued == NumIssues && recs.size() == 0) begin
        $display("slots %0d, init %0d, frozen %0d, clamped %0d, error saturated %0d, checks %0d",
                 issued, count_init, count_freeze, count_clamp, count_err_sat, checks);
        if (errors == 0 && checks > 6 * NumIssues) begin
          $display("PASS");
        end else begin
          $error("%0d mismatches in %0d checks", errors, checks);
        end
        $finish;
      end
    end
  end

endmodule
