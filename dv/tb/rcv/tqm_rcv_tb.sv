// =============================================================================
// tqm_rcv_tb.sv : recovery blocks testbench
// =============================================================================

module tqm_rcv_tb;
  import tqm_pkg::*;
  import tqm_rcv_pkg::*;
  import tqm_rcv_ref_pkg::*;

  localparam int Chans = 4;
  localparam int unsigned FdDigits = (DataW + 1) / 2;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int                              errors = 0;

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  logic                            fd_in_valid;
  fd_state_t                       fd_state_in;
  logic        [FdDigits-1:0][2:0] fd_gain_digits;
  cplx_t                           fd_y;
  qam_e                            fd_qam;
  logic                            fd_clear;
  logic                            fd_hold;
  logic                            fd_out_valid;
  fd_state_t                       fd_state_out;
  logic signed [  FdErrW-1:0]      fd_err;
  logic                            fd_lock;

  // The carrier unit recodes the gain ahead of its register. Here the digits
  // come straight from the gain of the driven state.
  tqm_booth #(
      .Width(DataW)
  ) u_fd_gain_digits (
      .value ({1'b0, fd_state_in.gain}),
      .negate(1'b0),
      .digits(fd_gain_digits)
  );

  tqm_car_fd u_fd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fd_in_valid),
      .state_in   (fd_state_in),
      .gain_digits(fd_gain_digits),
      .y          (fd_y),
      .qam        (fd_qam),
      .clear      (fd_clear),
      .hold       (fd_hold),
      .out_valid  (fd_out_valid),
      .state_out  (fd_state_out),
      .fd_err     (fd_err),
      .fd_lock    (fd_lock)
  );

  logic                        sw_in_valid;
  logic        [      ChW-1:0] sw_ch;
  sup_state_e                  sw_state;
  logic                        sw_fd_lock;
  logic                        sw_hold;
  cfg_sweep_t                  sw_cfg;
  logic        [         15:0] sw_rate;
  logic        [    NumCh-1:0] sw_restart;
  logic                        sw_out_valid;
  logic signed [PhaseAccW-1:0] sw_off;
  logic                        sw_expired;

  tqm_car_sweep u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sw_in_valid),
      .ch        (sw_ch),
      .sup_state (sw_state),
      .fd_lock   (sw_fd_lock),
      .hold      (sw_hold),
      .sweep     (sw_cfg),
      .rate_ratio(sw_rate),
      .restart   (sw_restart),
      .out_valid (sw_out_valid),
      .sweep_off (sw_off),
      .expired   (sw_expired)
  );

  logic                    jp_err_valid;
  cplx_t                   jp_err;
  logic                    jp_in_valid;
  jump_state_t             jp_state_in;
  logic signed [DataW-1:0] jp_pd;
  qam_e                    jp_qam;
  logic                    jp_clear;
  logic                    jp_hold;
  logic                    jp_out_valid;
  jump_state_t             jp_state_out;
  logic                    jp_jump;
  logic                    jp_dir;
  logic                    jp_dir_valid;

  tqm_car_jump u_jump (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_valid      (jp_err_valid),
      .err            (jp_err),
      .in_valid       (jp_in_valid),
      .state_in       (jp_state_in),
      .pd             (jp_pd),
      .qam            (jp_qam),
      .clear          (jp_clear),
      .hold           (jp_hold),
      .out_valid      (jp_out_valid),
      .state_out      (jp_state_out),
      .phase_jump     (jp_jump),
      .phase_dir      (jp_dir),
      .phase_dir_valid(jp_dir_valid)
  );

  sweep_model_t sweep_ref[NumCh];

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic real gauss();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom_range(0, 1 << 20)) / real'(1 << 20);
    return sum - 6.0;
  endfunction

  function automatic int rand_level(int code);
    int lv = levels_of(code);
    return 2 * $urandom_range(0, lv - 1) - lv + 1;
  endfunction

  task automatic slot_wait();
    repeat (SlotCycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Frequency detector run
  // ---------------------------------------------------------------------------
  // Channels share the pipeline in turn, one slot each, as in the engine. The
  // testbench keeps each channel's state as the carrier context would.
  fd_state_t fd_ctx      [Chans];
  int        fd_code     [Chans];
  real       fd_df       [Chans];
  real       fd_amp      [Chans];
  real       fd_noise    [Chans];
  int        fd_lock_seen[Chans];
  longint    fd_err_sum  [Chans];
  int        fd_err_n    [Chans];

  task automatic fd_run(input int symbols, input bit random_mode, input int settle);
    fd_model_t want;
    longint want_err;
    bit want_lock;
    for (int ch = 0; ch < Chans; ch++) begin
      fd_lock_seen[ch] = 0;
      fd_err_sum[ch] = 0;
      fd_err_n[ch] = 0;
    end
    for (int k = 0; k < symbols; k++) begin
      for (int ch = 0; ch < Chans; ch++) begin
        real ai, aq, ri, rq, ph;
        longint yi, yq;
        bit clear, hold;
        if (random_mode) begin
          yi = longint'($urandom_range(0, 65535)) - 32768;
          yq = longint'($urandom_range(0, 65535)) - 32768;
          if ($urandom_range(0, 3) == 0) begin
            yi = yi >>> $urandom_range(0, 12);
            yq = yq >>> $urandom_range(0, 12);
          end
          clear = $urandom_range(0, 199) == 0;
          hold = $urandom_range(0, 15) == 0;
          fd_code[ch] = $urandom_range(0, 4);
        end else begin
          ph = 2.0 * Pi * fd_df[ch] * real'(k);
          ai = fd_amp[ch] * real'(rand_level(fd_code[ch]));
          aq = fd_amp[ch] * real'(rand_level(fd_code[ch]));
          ri = 512.0 * (ai * $cos(ph) - aq * $sin(ph)) + fd_noise[ch] * gauss();
          rq = 512.0 * (ai * $sin(ph) + aq * $cos(ph)) + fd_noise[ch] * gauss();
          yi = sat(longint'($floor(ri + 0.5)), 16);
          yq = sat(longint'($floor(rq + 0.5)), 16);
          clear = k == 0;
          hold = 1'b0;
        end
        fd_in_valid <= 1'b1;
        fd_state_in <= fd_ctx[ch];
        fd_y.i <= DataW'(yi);
        fd_y.q <= DataW'(yq);
        fd_qam <= qam_e'(fd_code[ch]);
        fd_clear <= clear;
        fd_hold <= hold;
        @(posedge clk);
        fd_in_valid <= 1'b0;
        repeat (LFd) @(posedge clk);
        #0;
        fd_model(fd_unpack(fd_ctx[ch]), yi, yq, fd_code[ch], clear, hold, want, want_err,
                 want_lock);
        if (!fd_out_valid || !fd_same(
                fd_unpack(fd_state_out), want
            ) || longint'(fd_err) != want_err || fd_lock != want_lock) begin
          errors++;
          if (errors < 10)
            $error(
                "fd ch %0d symbol %0d: err %0d/%0d lock %0d/%0d state match %0d",
                ch,
                k,
                fd_err,
                want_err,
                fd_lock,
                want_lock,
                fd_same(
                    fd_unpack(fd_state_out), want
                )
            );
        end
        fd_ctx[ch] = fd_state_out;
        if (k >= settle) begin
          if (fd_lock) fd_lock_seen[ch]++;
          fd_err_sum[ch] += longint'(fd_err);
          fd_err_n[ch]++;
        end
      end
    end
  endtask

  task automatic fd_test();
    fd_model_t dummy;
    $display("fd: random words");
    fd_run(800, 1'b1, 0);

    $display("fd: rotating constellations");
    fd_code  = '{0, 4, 2, 0};
    fd_df    = '{0.01, -0.015, 0.1, 0.0};
    fd_amp   = '{1.0, 1.0, 1.0, 0.0};
    fd_noise = '{40.0, 60.0, 40.0, 1500.0};
    fd_run(8000, 1'b0, 4000);
    for (int ch = 0; ch < Chans; ch++) begin
      real mean = real'(fd_err_sum[ch]) / real'(fd_err_n[ch]) / 65536.0;
      $display("fd: ch %0d df %f mean fd_err %f lock %0d of %0d", ch, fd_df[ch], mean,
               fd_lock_seen[ch], fd_err_n[ch]);
      if (ch < 2) begin
        if (mean * fd_df[ch] <= 0.0 || mean / fd_df[ch] < 0.75 || mean / fd_df[ch] > 1.25) begin
          errors++;
          $error("fd: ch %0d frequency error %f for df %f", ch, mean, fd_df[ch]);
        end
        if (fd_lock_seen[ch] < fd_err_n[ch] / 2) begin
          errors++;
          $error("fd: ch %0d locked in %0d of %0d symbols", ch, fd_lock_seen[ch], fd_err_n[ch]);
        end
      end else if (fd_lock_seen[ch] != 0) begin
        errors++;
        $error("fd: ch %0d locked without a usable carrier", ch);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sweep run
  // ---------------------------------------------------------------------------
  task automatic sweep_slot(input int ch, input sup_state_e state, input bit lock,
                            input cfg_sweep_t cfg, input logic [15:0] rate, output longint offset,
                            output bit advanced, output bit expired, input bit hold = 1'b0);
    longint want;
    sw_in_valid <= 1'b1;
    sw_ch <= ChW'(ch);
    sw_state <= state;
    sw_fd_lock <= lock;
    sw_hold <= hold;
    sw_cfg <= cfg;
    sw_rate <= rate;
    @(posedge clk);
    sw_in_valid <= 1'b0;
    sweep_model(sweep_ref[ch], state, lock, hold, cfg, advanced, expired);
    offset = sweep_ref[ch].offset;
    want   = rsat(sweep_ref[ch].offset * longint'(rate), 8, 24);
    repeat (LSweep) @(posedge clk);
    #0;
    if (!sw_out_valid || longint'(sw_off) != want || sw_expired !== expired) begin
      errors++;
      if (errors < 10)
        $error(
            "sweep ch %0d: offset %0d expired %b, expected %0d %b",
            ch,
            sw_off,
            sw_expired,
            want,
            expired
        );
    end
    repeat (SlotCycles - LSweep + 4) @(posedge clk);
  endtask

  task automatic sweep_restart(input int ch);
    sw_restart <= NumCh'(1) << ch;
    @(posedge clk);
    sw_restart <= '0;
    sweep_ref[ch] = sweep_reset_model();
  endtask

  // ACQUIRE slots until the dwell expires, then the COLD slot that advances
  task automatic sweep_dwell(input bit lock, input cfg_sweep_t cfg, output int slots,
                             output longint offset);
    bit advanced, expired;
    longint start;
    start = sweep_ref[0].offset;
    slots = 0;
    do begin
      sweep_slot(0, SUP_ACQUIRE, lock, cfg, 16'h4000, offset, advanced, expired);
      slots++;
      if (advanced || offset != start) begin
        errors++;
        $error("sweep: position left inside ACQUIRE after %0d symbols", slots);
      end
    end while (!expired && slots < 4096);
    sweep_slot(0, SUP_ACQUIRE, lock, cfg, 16'h4000, offset, advanced, expired);
    if (!expired || offset != start) begin
      errors++;
      $error("sweep: expiry not held in ACQUIRE");
    end
    sweep_slot(0, SUP_COLD, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    if (!advanced || expired) begin
      errors++;
      $error("sweep: COLD after expiry did not advance");
    end
  endtask

  task automatic sweep_test();
    cfg_sweep_t cfg;
    longint offset, order[$], expect_order[$];
    bit advanced, expired;
    int slots;

    // Dwell 2 expires at D >= 64, which takes 32 symbols without fd_lock
    // (D + 2 each) and 64 with it (D + 1 each).
    $display("sweep: order and dwell");
    cfg.step = 16'd100;
    cfg.range = 16'd250;
    cfg.dwell = 16'd2;
    expect_order = '{100, -100, 200, -200, 0, 100, -100, 200, -200, 0};
    while (order.size() < expect_order.size()) begin
      sweep_dwell(1'b0, cfg, slots, offset);
      order.push_back(offset);
      if (slots != 32) begin
        errors++;
        $error("sweep: expired after %0d symbols without lock, expected 32", slots);
      end
    end
    if (order != expect_order) begin
      errors++;
      $error("sweep: position order %p", order);
    end

    $display("sweep: dwell with detector lock");
    sweep_dwell(1'b1, cfg, slots, offset);
    if (slots != 64 || offset != 100) begin
      errors++;
      $error("sweep: locked dwell %0d symbols to %0d", slots, offset);
    end

    $display("sweep: no expiry with dwell 0 or outside ACQUIRE");
    begin
      cfg_sweep_t endless = cfg;
      endless.dwell = '0;
      repeat (80) begin
        sweep_slot(0, SUP_ACQUIRE, 1'b0, endless, 16'h4000, offset, advanced, expired);
        if (expired || advanced) begin
          errors++;
          $error("sweep: expiry with dwell 0");
        end
      end
      repeat (40) begin
        sweep_slot(0, SUP_TRACK, 1'b0, cfg, 16'h4000, offset, advanced, expired);
        if (expired || advanced) begin
          errors++;
          $error("sweep: expiry outside ACQUIRE");
        end
      end
    end

    $display("sweep: skip after a failed lock");
    // Position 0 saw fd_lock during the locked dwell, and +100 sees it now and goes
    // cold without LOCKED, so both are passed over in the next pass.
    sweep_slot(0, SUP_ACQUIRE, 1'b1, cfg, 16'h4000, offset, advanced, expired);
    sweep_slot(0, SUP_TRACK, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    sweep_slot(0, SUP_COLD, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    if (offset != -100) begin
      errors++;
      $error("sweep: cold advance to %0d", offset);
    end
    // Position -100 reaches LOCKED, then goes cold: kept.
    sweep_slot(0, SUP_ACQUIRE, 1'b1, cfg, 16'h4000, offset, advanced, expired);
    sweep_slot(0, SUP_LOCKED, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    sweep_slot(0, SUP_COLD, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    order = {};
    repeat (5) begin
      sweep_slot(0, SUP_COLD, 1'b0, cfg, 16'h4000, offset, advanced, expired);
      order.push_back(offset);
      while (sweep_ref[0].pass) begin
        sweep_slot(0, SUP_ACQUIRE, 1'b0, cfg, 16'h4000, offset, advanced, expired);
        order.push_back(offset);
      end
    end
    expect_order = '{-200, 0, 100, -100, 200, -200, 0};
    if (order != expect_order) begin
      errors++;
      $error("sweep: second pass %p, expected %p", order, expect_order);
    end

    $display("sweep: restart and random use");
    sweep_restart(0);
    sweep_slot(0, SUP_WARM, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    if (offset != 0) begin
      errors++;
      $error("sweep: restart left offset %0d", offset);
    end

    $display("sweep: frozen symbols keep the dwell count");
    // 16 unfrozen symbols take D to 32, then 40 frozen ones must not expire the
    // dwell, and the next 16 unfrozen ones must.
    begin
      longint start = offset;
      for (int k = 0; k < 72; k++) begin
        bit frozen = k >= 16 && k < 56;
        sweep_slot(0, SUP_ACQUIRE, 1'b0, cfg, 16'h4000, offset, advanced, expired, frozen);
        if (expired != (k == 71) || offset != start) begin
          errors++;
          $error("sweep: held dwell, symbol %0d expired %b", k, expired);
        end
      end
      sweep_slot(0, SUP_COLD, 1'b0, cfg, 16'h4000, offset, advanced, expired);
    end

    for (int k = 0; k < 3000; k++) begin
      int ch = $urandom_range(0, NumCh - 1);
      sup_state_e state = sup_state_e'($urandom_range(0, 5));
      cfg.step  = 16'($urandom_range(0, 12000));
      cfg.range = 16'($urandom_range(0, 65535));
      cfg.dwell = 16'($urandom_range(0, 3));
      if ($urandom_range(0, 99) == 0) sweep_restart(ch);
      sweep_slot(ch, state, 1'($urandom_range(0, 1)), cfg, 16'($urandom_range(0, 65535)), offset,
                 advanced, expired, $urandom_range(0, 3) == 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Jump detector run
  // ---------------------------------------------------------------------------
  jump_state_t jump_ctx;

  // The slicer error leads pd by two cycles, as in the carrier unit.
  task automatic jump_slot(input longint pd, input longint err_i, input longint err_q,
                           input int qam, input bit clear, input bit hold, output bit jump,
                           output bit dir, output bit dir_valid);
    jump_model_t want;
    bit want_jump, want_dir, want_valid;
    jp_err_valid <= 1'b1;
    jp_err.i <= DataW'(err_i);
    jp_err.q <= DataW'(err_q);
    @(posedge clk);
    jp_err_valid <= 1'b0;
    jp_err <= '0;
    @(posedge clk);
    jp_in_valid <= 1'b1;
    jp_state_in <= jump_ctx;
    jp_pd <= DataW'(pd);
    jp_qam <= qam_e'(qam);
    jp_clear <= clear;
    jp_hold <= hold;
    @(posedge clk);
    jp_in_valid <= 1'b0;
    repeat (LJump) @(posedge clk);
    #0;
    jump_model(jump_unpack(jump_ctx), pd, err_i, err_q, qam, clear, hold, want, want_jump, want_dir,
               want_valid);
    if (!jp_out_valid || !jump_same(
            jump_unpack(jp_state_out), want
        ) || jp_jump != want_jump || jp_dir != want_dir || jp_dir_valid != want_valid) begin
      errors++;
      if (errors < 10)
        $error(
            "jump: jump %0d/%0d dir %0d/%0d valid %0d/%0d",
            jp_jump,
            want_jump,
            jp_dir,
            want_dir,
            jp_dir_valid,
            want_valid
        );
    end
    jump_ctx = jp_state_out;
    jump = jp_jump;
    dir = jp_dir;
    dir_valid = jp_dir_valid;
  endtask

  function automatic longint random_word();
    longint word = longint'($urandom_range(0, 65535)) - 32768;
    if ($urandom_range(0, 1) == 0) word = word >>> $urandom_range(0, 12);
    return word;
  endfunction

  function automatic longint noise(real sigma);
    return longint'($floor(sigma * gauss() + 0.5));
  endfunction

  task automatic jump_test();
    bit jump, dir, valid;
    int found, dirs, given, at, centre;
    real amp, sign;

    $display("jump: random words");
    for (int k = 0; k < 6000; k++)
      jump_slot(random_word(), random_word(), random_word(), $urandom_range(0, 7), $urandom_range(
                0, 2999) == 0, $urandom_range(0, 15) == 0, jump, dir, valid);

    // Three symbols of large error of random sign at symbol 1500 of every 2000,
    // at 256-QAM, where no direction is given
    foreach (amp_list[index]) begin
      amp = amp_list[index];
      $display("jump: bursts of %0.0f sigma in noise", amp);
      jump_slot(0, 0, 0, 4, 1'b1, 1'b0, jump, dir, valid);
      found = 0;
      given = 0;
      for (int k = 0; k < 8000; k++) begin
        longint pd = noise(40.0);
        longint err_i = noise(100.0);
        longint err_q = noise(100.0);
        centre = k % 2000 - 1500;
        if (centre >= -1 && centre <= 1) begin
          err_i += longint'(($urandom_range(0, 1) == 0 ? 100.0 : -100.0) * amp);
          err_q += longint'(($urandom_range(0, 1) == 0 ? 100.0 : -100.0) * amp);
        end
        jump_slot(pd, err_i, err_q, 4, 1'b0, 1'b0, jump, dir, valid);
        if (jump) begin
          found++;
          given += valid;
          at = centre;
          if (at < 1 || at > 10) begin
            errors++;
            $error("jump: detection at symbol %0d from the burst", at);
          end
        end
      end
      if (found != 4 || given != 0) begin
        errors++;
        $error("jump: %0d detections, %0d with a direction, expected 4 and 0", found, given);
      end
    end

    // A turn pair at 16-QAM: the older symbol turned forward and the newer one
    // backward for +90 degrees, each error within its decision cell
    $display("jump: turn pairs at 16-QAM");
    jump_slot(0, 0, 0, 0, 1'b1, 1'b0, jump, dir, valid);
    found = 0;
    dirs  = 0;
    for (int k = 0; k < 8000; k++) begin
      longint pd = noise(10.0);
      longint err_i = noise(40.0);
      longint err_q = noise(40.0);
      centre = k % 2000 - 1500;
      sign   = (k / 2000) % 2 == 0 ? 1.0 : -1.0;
      if (centre == 0 || centre == 1) begin
        err_i += 280;
        err_q -= 280;
        pd += longint'((centre == 0 ? 400.0 : -400.0) * sign);
      end
      jump_slot(pd, err_i, err_q, 0, 1'b0, 1'b0, jump, dir, valid);
      if (jump) begin
        found++;
        if (valid && dir == (sign > 0.0)) dirs++;
      end
    end
    if (found != 4 || dirs != 4) begin
      errors++;
      $error("jump: %0d detections with %0d right directions, expected 4", found, dirs);
    end

    $display("jump: noise only");
    jump_slot(0, 0, 0, 2, 1'b1, 1'b0, jump, dir, valid);
    found = 0;
    for (int k = 0; k < 20000; k++) begin
      jump_slot(noise(40.0), noise(100.0), noise(100.0), 2, 1'b0, 1'b0, jump, dir, valid);
      if (jump) found++;
    end
    if (found != 0) begin
      errors++;
      $error("jump: %0d detections on noise", found);
    end
  endtask

  real amp_list[2] = '{4.0, 10.0};

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    fd_in_valid = 1'b0;
    sw_in_valid = 1'b0;
    sw_hold = 1'b0;
    sw_restart = '0;
    jp_err_valid = 1'b0;
    jp_err = '0;
    jp_in_valid = 1'b0;
    jp_qam = qam_e'(0);
    fd_clear = 1'b0;
    fd_hold = 1'b0;
    jp_clear = 1'b0;
    jp_hold = 1'b0;
    for (int ch = 0; ch < NumCh; ch++) sweep_ref[ch] = sweep_reset_model();
    for (int ch = 0; ch < Chans; ch++) fd_ctx[ch] = fd_state_reset();
    jump_ctx = '0;
    derive_constants();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int code = 0; code < 5; code++) begin
      if (ring_t[code] != longint'(fd_ring(
              qam_e'(code)
          )) || scale_g[code] != longint'(fd_scale(
              qam_e'(code)
          )) || level_k[code] != longint'(fd_level(
              qam_e'(code)
          ))) begin
        errors++;
        $error("constants of code %0d: ring %0d scale %0d level %0d", code, ring_t[code],
               scale_g[code], level_k[code]);
      end
    end

    fd_test();
    sweep_test();
    jump_test();

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
