// =============================================================================
// tqm_slc_tb.sv : slicer testbench against a brute-force reference
// =============================================================================

module tqm_slc_tb;

  import tqm_pkg::*;
  import tqm_slc_pkg::*;

  // ---------------------------------------------------------------------------
  // Run lengths and limits
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int GridStep   = 128;
  localparam int RandSlots  = 60000;  // after every channel has swept its grid
  localparam int Builds     = 2;      // 0: CrossEn = 1, 1: CrossEn = 0
  localparam int Ring       = 64;
  localparam real MerTol    = 0.04 * 256.0;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tqm_slot_if slot ();
  tqm_gate_if gate ();
  tqm_cplx_if y ();
  tqm_slc_if res[Builds] ();
  tqm_met_if met[Builds] ();
  tqm_seg_if #(.Width(SlcCtxW)) seg[Builds] ();

  tqm_slc #(
      .CrossEn(1'b1)
  ) u_cross (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.dst),
      .seg  (seg[0].unit),
      .y    (y.dst),
      .res  (res[0].src),
      .gate (gate.dst),
      .met  (met[0].slc)
  );

  tqm_slc #(
      .CrossEn(1'b0)
  ) u_square (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot.dst),
      .seg  (seg[1].unit),
      .y    (y.dst),
      .res  (res[1].src),
      .gate (gate.dst),
      .met  (met[1].slc)
  );

  // ---------------------------------------------------------------------------
  // Reference constellations
  // ---------------------------------------------------------------------------
  typedef struct {
    int i;
    int q;
  } point_t;

  point_t points[Builds]                                         [8][$];
  int     levels[     8] = '{4, 6, 8, 12, 16, 16, 16, 16};
  int     energy[     8] = '{10, 20, 42, 82, 170, 170, 170, 170};
  int     shifts[     8] = '{3, 4, 4, 5, 5, 5, 5, 5};

  function automatic bit removed(int build, int code, int a_i, int a_q);
    if (build != 0) return 1'b0;
    if (code == 1) return (a_i == 5 || a_i == -5) && (a_q == 5 || a_q == -5);
    if (code == 3) return (a_i >= 9 || a_i <= -9) && (a_q >= 9 || a_q <= -9);
    return 1'b0;
  endfunction

  initial begin
    for (int build = 0; build < Builds; build++) begin
      for (int code = 0; code < 8; code++) begin
        for (int a_i = 1 - levels[code]; a_i < levels[code]; a_i += 2) begin
          for (int a_q = 1 - levels[code]; a_q < levels[code]; a_q += 2) begin
            if (!removed(build, code, a_i, a_q)) points[build][code].push_back('{a_i, a_q});
          end
        end
      end
    end
    if (points[0][1].size() != 32 || points[0][3].size() != 128) begin
      $error("cross constellation sizes %0d %0d", points[0][1].size(), points[0][3].size());
    end
  end

  // nearest point by distance, ties to the larger I and then the larger Q
  function automatic point_t nearest(int build, int code, int y_i, int y_q);
    longint best;
    point_t pick;
    best = -1;
    for (int k = 0; k < points[build][code].size(); k++) begin
      point_t p;
      longint d;
      p = points[build][code][k];
      d = longint'(y_i - 512 * p.i) ** 2 + longint'(y_q - 512 * p.q) ** 2;
      if (best < 0 || d < best || (d == best && (p.i > pick.i || (p.i == pick.i && p.q > pick.q))))
      begin
        best = d;
        pick = p;
      end
    end
    return pick;
  endfunction

  function automatic int clamp(longint x, int lo, int hi);
    return (x < lo) ? lo : (x > hi) ? hi : int'(x);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus lists
  // ---------------------------------------------------------------------------
  // Channel c runs code c mod 5, and channel 15 the invalid code 7.
  int grid_i[16][$];
  int grid_q[16][$];
  int grid_at[16];
  int grid_pass[16];

  function automatic int code_of(int ch);
    return (ch == 15) ? 7 : ch % 5;
  endfunction

  initial begin
    for (int ch = 0; ch < 16; ch++) begin
      int span;
      int axis [$];
      axis.delete();
      span = (levels[code_of(ch)] + 2) * 512;
      for (int v = -span; v <= span; v += GridStep) axis.push_back(v);
      for (int v = -span; v <= span; v += 512) begin
        axis.push_back(v - 1);
        axis.push_back(v + 1);
      end
      axis.push_back(-32768);
      axis.push_back(32767);
      // every channel sweeps the full grid of its code, with both diagonals
      foreach (axis[a]) begin
        foreach (axis[b]) begin
          if ((a + b) % 3 == ch % 3) begin
            grid_i[ch].push_back(axis[a]);
            grid_q[ch].push_back(axis[b]);
          end
        end
        grid_i[ch].push_back(axis[a]);
        grid_q[ch].push_back(axis[a]);
        grid_i[ch].push_back(axis[a]);
        grid_q[ch].push_back(clamp(-axis[a], -32768, 32767));
      end
      grid_at[ch]   = 0;
      grid_pass[ch] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot records and reference state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     live;
    int     ch;
    int     code;
    bit     init;
    bit     freeze;
    int     y_i;
    int     y_q;
    point_t near0;
    point_t near1;
  } rec_t;

  typedef struct {
    longint sum;
    int     count;
    longint eshort;
    int     mer;
  } model_t;

  rec_t                 recs        [  Ring];
  logic   [SlcCtxW-1:0] store       [Builds] [16];
  model_t               model       [Builds] [16];
  bit                   started     [    16];
  int                   noise       [    16];
  longint               cyc;
  int                   issued;
  int                   rand_issued;
  int                   next_ch;
  int                   errors;
  int                   windows;
  int                   ties;
  bit                   grid_done;

  function automatic bit all_swept();
    foreach (grid_pass[ch]) if (grid_pass[ch] == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic rec_t rec_at(longint c);
    if (c < 0) return '{default: 0};
    if (!recs[c%Ring].live) return '{default: 0};
    return recs[c%Ring];
  endfunction

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  function automatic void check_res(int build, rec_t r, slc_res_t got);
    point_t p;
    int     level_i;
    int     level_q;
    int     soft_i;
    int     soft_q;
    int     err_i;
    int     err_q;
    int     s;
    p       = (build == 0) ? r.near0 : r.near1;
    level_i = (p.i + levels[r.code] - 1) / 2;
    level_q = (p.q + levels[r.code] - 1) / 2;
    s       = shifts[r.code];
    soft_i  = clamp((longint'(r.y_i) + (1 << (s - 1))) >>> s, -512, 511);
    soft_q  = clamp((longint'(r.y_q) + (1 << (s - 1))) >>> s, -512, 511);
    err_i   = clamp(r.y_i - 512 * p.i, -32768, 32767);
    err_q   = clamp(r.y_q - 512 * p.q, -32768, 32767);
    if (int'(got.dec.i) != p.i || int'(got.dec.q) != p.q
        || int'(got.level_i) != level_i || int'(got.level_q) != level_q
        || int'(signed'(got.soft_i)) != soft_i || int'(signed'(got.soft_q)) != soft_q
        || int'(got.err.i) != err_i || int'(got.err.q) != err_q) begin
      errors++;
      $error(
          "build %0d code %0d y (%0d, %0d): dec (%0d, %0d) level (%0d, %0d) soft (%0d, %0d) err (%0d, %0d), expected (%0d, %0d) (%0d, %0d) (%0d, %0d) (%0d, %0d)",
          build, r.code, r.y_i, r.y_q, got.dec.i, got.dec.q, got.level_i, got.level_q,
          signed'(got.soft_i), signed'(got.soft_q), got.err.i, got.err.q, p.i, p.q, level_i,
          level_q, soft_i, soft_q, err_i, err_q);
    end
  endfunction

  // window and short average, then MER against the real-valued formula
  function automatic void check_met(int build, rec_t r, logic [15:0] mer_db, logic mer_new,
                                    logic [15:0] err_short);
    model_t m;
    point_t p;
    longint e2;
    bit     close;
    real    exact;
    int     expect_mer;
    m = model[build][r.ch];
    if (r.init) m = '{sum: 0, count: 0, eshort: (1 << 27) - 1, mer: 0};
    p = (build == 0) ? r.near0 : r.near1;
    e2 = longint'(clamp(r.y_i - 512 * p.i, -32768, 32767)) ** 2 +
        longint'(clamp(r.y_q - 512 * p.q, -32768, 32767)) ** 2;
    if (e2 > (1 << 22) - 1) e2 = (1 << 22) - 1;
    close = (m.count == 1024);
    if (close) begin
      exact = 2560.0 * $log10(real'(energy[r.code]) * 268435456.0 / real'(m.sum > 0 ? m.sum : 1));
      if (exact < 0.0) exact = 0.0;
      if (mer_new !== 1'b1 || real'(mer_db) - exact > MerTol || exact - real'(mer_db) > MerTol)
      begin
        errors++;
        $error("build %0d ch %0d: MER %0d new %b, expected %f from sum %0d", build, r.ch, mer_db,
               mer_new, exact, m.sum);
      end
      m.mer   = int'(mer_db);
      m.sum   = 0;
      m.count = 0;
      windows++;
    end else if (mer_new !== 1'b0 || int'(mer_db) != m.mer) begin
      errors++;
      $error("build %0d ch %0d: MER %0d new %b, expected %0d held", build, r.ch, mer_db, mer_new,
             m.mer);
    end
    if (!r.freeze) begin
      m.sum = m.sum + e2;
      m.count++;
      m.eshort = m.eshort + ((32 * e2 - m.eshort) >>> 5);
    end
    if (int'(err_short) != int'(m.eshort >> 11)) begin
      errors++;
      $error("build %0d ch %0d: err_short %0d, expected %0d", build, r.ch, err_short,
             m.eshort >> 11);
    end
    model[build][r.ch] = m;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of one slot
  // ---------------------------------------------------------------------------
  function automatic rec_t new_slot(int ch);
    rec_t r;
    int   span;
    r.live      = 1'b1;
    r.ch        = ch;
    r.code      = code_of(ch);
    r.init      = !started[ch] || ($urandom_range(0, 1999) == 0);
    r.freeze    = ($urandom_range(0, 9) == 0);
    started[ch] = 1'b1;
    if (!grid_done) begin
      r.y_i = grid_i[ch][grid_at[ch]];
      r.y_q = grid_q[ch][grid_at[ch]];
      grid_at[ch]++;
      if (grid_at[ch] == grid_i[ch].size()) begin
        grid_at[ch] = 0;
        grid_pass[ch]++;
      end
    end else begin
      point_t p;
      if ($urandom_range(0, 999) == 0) noise[ch] = 1 << $urandom_range(0, 11);
      p     = points[0][r.code][$urandom_range(0, points[0][r.code].size()-1)];
      span  = noise[ch];
      r.y_i = clamp(512 * p.i + $signed($urandom_range(0, 2 * span)) - span, -32768, 32767);
      r.y_q = clamp(512 * p.q + $signed($urandom_range(0, 2 * span)) - span, -32768, 32767);
      if ($urandom_range(0, 49) == 0) begin
        r.y_i = $signed($urandom_range(0, 65535)) - 32768;
        r.y_q = $urandom_range(0, 1) ? r.y_i : -r.y_i;
        ties++;
      end
    end
    r.near0 = nearest(0, r.code, r.y_i, r.y_q);
    r.near1 = nearest(1, r.code, r.y_i, r.y_q);
    return r;
  endfunction

  function automatic slot_t descriptor(rec_t r);
    slot_t s;
    s              = '0;
    s.ch           = ChW'(r.ch);
    s.init         = r.init;
    s.cfg.mode.qam = qam_e'(r.code);
    return s;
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
      for (int build = 0; build < Builds; build++) begin
        slc_res_t got;
        r   = rec_at(cyc - TSlc);
        got = (build == 0) ? res[0].res : res[1].res;
        if (((build == 0) ? res[0].valid : res[1].valid) !== r.live) begin
          errors++;
          $error("build %0d: res.valid %b at cycle %0d", build,
                 (build == 0) ? res[0].valid : res[1].valid, cyc);
        end
        if (r.live) check_res(build, r, got);

        r = rec_at(cyc - TMet);
        if (((build == 0) ? met[0].valid : met[1].valid) !== r.live) begin
          errors++;
          $error("build %0d: met.valid wrong at cycle %0d", build, cyc);
        end
        if (r.live) begin
          if (build == 0) check_met(0, r, met[0].mer_db, met[0].mer_new, met[0].err_short);
          else check_met(1, r, met[1].mer_db, met[1].mer_new, met[1].err_short);
        end

        r = rec_at(cyc - TSlcWr);
        if (((build == 0) ? seg[0].wr_valid : seg[1].wr_valid) !== r.live) begin
          errors++;
          $error("build %0d: seg.wr_valid wrong at cycle %0d", build, cyc);
        end
        if (r.live) store[build][r.ch] <= (build == 0) ? seg[0].wr_data : seg[1].wr_data;
      end

      // inputs of the next cycle
      now = cyc + 1;
      recs[now%Ring].live = 1'b0;
      if (now % SlotCycles == 0 && rand_issued < RandSlots && $urandom_range(0, 7) != 0) begin
        recs[now%Ring] = new_slot(next_ch);
        next_ch = (next_ch + 1) % 16;
        issued++;
        if (grid_done) rand_issued++;
      end
      r = rec_at(now);
      slot.valid <= r.live;
      slot.slot  <= r.live ? descriptor(r) : slot_t'('x);

      r = rec_at(now - TGate);
      gate.valid <= r.live;
      gate.gate  <= '{freeze: r.freeze, impulse: 1'b0, loss: 1'b0};

      r = rec_at(now - (TSlcRd + 1));
      for (int build = 0; build < Builds; build++) begin
        if (build == 0) begin
          seg[0].rd_valid <= r.live;
          seg[0].rd_data  <= r.live ? store[0][r.ch] : 'x;
        end else begin
          seg[1].rd_valid <= r.live;
          seg[1].rd_data  <= r.live ? store[1][r.ch] : 'x;
        end
      end

      r = rec_at(now - TY);
      y.valid <= r.live;
      y.data.i <= r.live ? 16'(r.y_i) : 'x;
      y.data.q <= r.live ? 16'(r.y_q) : 'x;

      cyc <= now;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n       = 1'b0;
    issued      = 0;
    rand_issued = 0;
    next_ch     = 0;
    errors      = 0;
    windows     = 0;
    ties        = 0;
    grid_done   = 1'b0;
    foreach (started[ch]) started[ch] = 1'b0;
    foreach (noise[ch]) noise[ch] = 64;
    foreach (recs[k]) recs[k].live = 1'b0;
    slot.valid      = 1'b0;
    gate.valid      = 1'b0;
    y.valid         = 1'b0;
    seg[0].rd_valid = 1'b0;
    seg[1].rd_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // grid until every channel has covered its list once, then noisy points
    forever begin
      @(posedge clk);
      if (all_swept()) break;
    end
    grid_done = 1'b1;
    $display("grid done after %0d slots", issued);
    wait (rand_issued >= RandSlots);
    repeat (80) @(posedge clk);

    if (windows < 100) begin
      errors++;
      $error("only %0d MER windows closed", windows);
    end
    $display("%0d slots, %0d MER windows, %0d diagonal points, %0d errors", issued, windows, ties,
             errors);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
