// =============================================================================
// tqm_ctx_tb.sv : context unit testbench with a cycle model
// =============================================================================

module tqm_ctx_tb;
  import tqm_pkg::*;

  // ---------------------------------------------------------------------------
  // Build
  // ---------------------------------------------------------------------------
  localparam int unsigned Channels = NumCh;
  localparam int unsigned NumSeg = 9;
  localparam int unsigned MaxSegW = 520;
  localparam int unsigned Cycles = 24000;

  localparam int unsigned SegTim = 0;
  localparam int unsigned SegAgc = 1;
  localparam int unsigned SegEq = 2;
  localparam int unsigned SegCoef = 3;
  localparam int unsigned SegCar = 4;
  localparam int unsigned SegSlc = 5;
  localparam int unsigned SegSup = 6;
  localparam int unsigned SegLine = 7;
  localparam int unsigned SegEqLine = 8;

  // The two lines and COEF exceed the flop limit, so they run on the macro
  // models
  localparam int unsigned TimW = 120;
  localparam int unsigned LineW = 300;
  localparam int unsigned AgcW = 20;
  localparam int unsigned EqW = 40;
  localparam int unsigned CoefRowW = MaxSegW;
  localparam int unsigned CarW = 32;
  localparam int unsigned SlcW = 16;
  localparam int unsigned SupW = 24;
  localparam int unsigned EqLineW = 280;

  localparam int unsigned SegWidth[NumSeg] = '{
      TimW,
      AgcW,
      EqW,
      CoefRowW,
      CarW,
      SlcW,
      SupW,
      LineW,
      EqLineW
  };
  localparam int unsigned SegRd[NumSeg] = '{
      TTimRd,
      TAgcRd,
      TEqRd,
      TCoefRd,
      TCarRd,
      TSlcRd,
      TSupRd,
      TLineRd,
      TEqLineRd
  };
  localparam int unsigned SegWr[NumSeg] = '{
      TTimWr,
      TAgcWr,
      TEqWr,
      TCoefWr,
      TCarWr,
      TSlcWr,
      TSupWr,
      TLineWr,
      TEqLineWr
  };

  typedef logic [MaxSegW-1:0] seg_word_t;

  logic clk;
  logic rst_n;

  logic s_valid;
  logic s_ready;
  smp_t s_data;
  logic [ChW-1:0] s_id;
  logic m_valid;
  logic m_ready;
  logic [OutDataW-1:0] m_data;

  tqm_csr_if csr ();
  tqm_mode_if mode ();
  tqm_slot_if slot ();
  tqm_win_if win ();
  tqm_need_if need ();
  tqm_beat_if beat ();
  tqm_seg_if #(.Width(TimW)) seg_tim ();
  tqm_seg_if #(.Width(AgcW)) seg_agc ();
  tqm_seg_if #(.Width(EqW)) seg_eq ();
  tqm_seg_if #(.Width(CoefRowW)) seg_coef ();
  tqm_seg_if #(.Width(CarW)) seg_car ();
  tqm_seg_if #(.Width(SlcW)) seg_slc ();
  tqm_seg_if #(.Width(SupW)) seg_sup ();
  tqm_seg_if #(.Width(LineW)) seg_line ();
  tqm_seg_if #(.Width(EqLineW)) seg_eq_line ();

  tqm_ctx #(
      .TimW    (TimW),
      .LineW   (LineW),
      .AgcW    (AgcW),
      .EqW     (EqW),
      .EqLineW (EqLineW),
      .CoefRowW(CoefRowW),
      .CarW    (CarW),
      .SlcW    (SlcW),
      .SupW    (SupW),
      .Channels(Channels)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .s_id       (s_id),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .csr        (csr),
      .mode       (mode),
      .slot       (slot),
      .win        (win),
      .need       (need),
      .beat       (beat),
      .seg_tim    (seg_tim),
      .seg_line   (seg_line),
      .seg_agc    (seg_agc),
      .seg_eq     (seg_eq),
      .seg_eq_line(seg_eq_line),
      .seg_coef   (seg_coef),
      .seg_car    (seg_car),
      .seg_slc    (seg_slc),
      .seg_sup    (seg_sup)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Segment ports as arrays
  // ---------------------------------------------------------------------------
  logic seg_rd_valid[NumSeg];
  seg_word_t seg_rd_data[NumSeg];
  logic seg_wr_valid[NumSeg];
  seg_word_t seg_wr_data[NumSeg];

  always_comb begin
    seg_rd_valid[SegTim] = seg_tim.rd_valid;
    seg_rd_valid[SegAgc] = seg_agc.rd_valid;
    seg_rd_valid[SegEq] = seg_eq.rd_valid;
    seg_rd_valid[SegCoef] = seg_coef.rd_valid;
    seg_rd_valid[SegCar] = seg_car.rd_valid;
    seg_rd_valid[SegSlc] = seg_slc.rd_valid;
    seg_rd_valid[SegSup] = seg_sup.rd_valid;
    seg_rd_valid[SegLine] = seg_line.rd_valid;
    seg_rd_valid[SegEqLine] = seg_eq_line.rd_valid;
    seg_rd_data[SegTim] = MaxSegW'(seg_tim.rd_data);
    seg_rd_data[SegAgc] = MaxSegW'(seg_agc.rd_data);
    seg_rd_data[SegEq] = MaxSegW'(seg_eq.rd_data);
    seg_rd_data[SegCoef] = MaxSegW'(seg_coef.rd_data);
    seg_rd_data[SegCar] = MaxSegW'(seg_car.rd_data);
    seg_rd_data[SegSlc] = MaxSegW'(seg_slc.rd_data);
    seg_rd_data[SegSup] = MaxSegW'(seg_sup.rd_data);
    seg_rd_data[SegLine] = MaxSegW'(seg_line.rd_data);
    seg_rd_data[SegEqLine] = MaxSegW'(seg_eq_line.rd_data);
  end

  assign seg_tim.wr_valid = seg_wr_valid[SegTim];
  assign seg_agc.wr_valid = seg_wr_valid[SegAgc];
  assign seg_eq.wr_valid = seg_wr_valid[SegEq];
  assign seg_coef.wr_valid = seg_wr_valid[SegCoef];
  assign seg_car.wr_valid = seg_wr_valid[SegCar];
  assign seg_slc.wr_valid = seg_wr_valid[SegSlc];
  assign seg_sup.wr_valid = seg_wr_valid[SegSup];
  assign seg_line.wr_valid = seg_wr_valid[SegLine];
  assign seg_eq_line.wr_valid = seg_wr_valid[SegEqLine];
  assign seg_tim.wr_data = TimW'(seg_wr_data[SegTim]);
  assign seg_agc.wr_data = AgcW'(seg_wr_data[SegAgc]);
  assign seg_eq.wr_data = EqW'(seg_wr_data[SegEq]);
  assign seg_coef.wr_data = CoefRowW'(seg_wr_data[SegCoef]);
  assign seg_car.wr_data = CarW'(seg_wr_data[SegCar]);
  assign seg_slc.wr_data = SlcW'(seg_wr_data[SegSlc]);
  assign seg_sup.wr_data = SupW'(seg_wr_data[SegSup]);
  assign seg_line.wr_data = LineW'(seg_wr_data[SegLine]);
  assign seg_eq_line.wr_data = EqLineW'(seg_wr_data[SegEqLine]);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned ch;
    int unsigned seq;
    bit init;
    bit restore;
    bit save;
    int unsigned need;
  } issued_t;

  issued_t issued[int];  // by issue cycle
  issued_t slot_dummy;

  int unsigned cycle;
  int unsigned phase;
  bit ready_in;
  int errors;

  // buffer and scheduler
  smp_t buffer[Channels][$];
  int unsigned need_of[Channels];
  bit configured[Channels];
  bit ctx_valid[Channels];
  bit in_flight[Channels];
  bit pending[Channels];
  bit first_pend[Channels];
  int unsigned seq_of[Channels];
  bit saved_valid[Channels];
  int unsigned last_issue;
  bit pick_valid;
  int unsigned pick_ch;

  // segments
  seg_word_t shadow[NumSeg][Channels];
  bit shadow_valid[NumSeg][Channels];
  seg_word_t saved_shadow[Channels];
  bit saved_shadow_valid[Channels];
  seg_word_t coef_hold;
  bit seg_wr_valid_at_coef;  // COEF write of the slot now at TCoefSave

  // output queues
  beat_t queue[Channels][$];
  bit drop_pend[Channels];
  int unsigned last_read;
  bit out_valid;
  beat_t out_beat;
  bit skid_valid;
  beat_t skid_beat;
  bit read_pend;
  beat_t read_beat;

  // expectations for the next cycle
  bit exp_ev_disabled;
  bit exp_ev_overflow;
  int unsigned exp_ev_overflow_ch;
  bit exp_ev_drop;
  int unsigned exp_ev_drop_ch;
  bit exp_rsp_valid;
  int unsigned exp_rsp_off;
  smp_t exp_rsp_smp[4];

  // statistics
  int unsigned n_issue;
  int unsigned n_accept;
  int unsigned n_overflow;
  int unsigned n_disabled;
  int unsigned n_drop;
  int unsigned n_restart;
  int unsigned n_out;
  int unsigned n_window;
  int unsigned n_seg_check;
  int unsigned n_restore;

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  int unsigned in_rate;  // percent of cycles with an input beat
  int unsigned ready_rate;  // percent of cycles with m_ready
  int unsigned reset_at;
  int unsigned reset_len;
  int unsigned hot_ch;

  function automatic seg_word_t random_word();
    seg_word_t word;
    for (int i = 0; i < MaxSegW; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  function automatic seg_word_t mask_word(int unsigned seg, seg_word_t word);
    seg_word_t mask;
    mask = '0;
    for (int i = 0; i < SegWidth[seg]; i++) mask[i] = 1'b1;
    return word & mask;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    logic [$bits(cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(cfg_t); i += 32) bits[i+:32] = $urandom();
    cfg = cfg_t'(bits);
    // need after restart from 4 to 11 samples
    cfg.tim_step = 32'($urandom_range(32'h0080_0000, 32'h047F_FFFF));
    return cfg;
  endfunction

  function automatic mode_t random_mode();
    mode_t m;
    m = mode_t'($urandom());
    m.state = sup_state_e'($urandom_range(0, 5));
    return m;
  endfunction

  function automatic int unsigned restart_need(logic [31:0] tim_step);
    int unsigned value;
    value = int'(tim_step >> 23) + 3;
    return (value > 31) ? 31 : value;
  endfunction

  function automatic bit has_slot(int unsigned offset, output issued_t slot_info);
    if (cycle < offset) return 1'b0;
    if (!issued.exists(int'(cycle - offset))) return 1'b0;
    slot_info = issued[int'(cycle-offset)];
    return 1'b1;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the reference
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    issued.delete();
    phase = 0;
    ready_in = 0;
    for (int c = 0; c < Channels; c++) begin
      buffer[c].delete();
      queue[c].delete();
      need_of[c] = 0;
      configured[c] = 0;
      ctx_valid[c] = 0;
      in_flight[c] = 0;
      pending[c] = 0;
      first_pend[c] = 0;
      seq_of[c] = 0;
      saved_valid[c] = 0;
      drop_pend[c] = 0;
    end
    last_issue = Channels - 1;
    last_read = Channels - 1;
    pick_valid = 0;
    pick_ch = 0;
    out_valid = 0;
    skid_valid = 0;
    read_pend = 0;
    exp_ev_disabled = 0;
    exp_ev_overflow = 0;
    exp_ev_drop = 0;
    exp_rsp_valid = 0;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the reference, checked against the unit
  // ---------------------------------------------------------------------------
  task automatic step();
    bit issue;
    issued_t info;
    issued_t here;
    bit restart_run[Channels];
    bit ready[Channels];
    bit beat_in;
    bit enabled;
    bit full;
    bit accept;
    int unsigned in_ch;
    bit need_hit;
    int unsigned need_ch;
    bit pop;
    int unsigned held;
    bit room;
    bit read_go;
    int unsigned read_ch;
    beat_t read_now;
    bit write_hit;
    int unsigned write_ch;

    // stream outputs
    if (s_ready !== ready_in) fail($sformatf("s_ready %b, expected %b", s_ready, ready_in));
    if (m_valid !== out_valid) fail($sformatf("m_valid %b, expected %b", m_valid, out_valid));
    else if (out_valid && m_data !== out_beat)
      fail($sformatf("m_data %h, expected %h", m_data, out_beat));

    // events of the last cycle
    if (csr.ev_disabled !== exp_ev_disabled) fail("ev_disabled");
    if (csr.ev_overflow !== exp_ev_overflow) fail("ev_overflow");
    else if (exp_ev_overflow && csr.ev_overflow_ch !== ChW'(exp_ev_overflow_ch))
      fail("ev_overflow_ch");
    if (csr.ev_drop !== exp_ev_drop) fail("ev_drop");
    else if (exp_ev_drop && csr.ev_drop_ch !== ChW'(exp_ev_drop_ch)) fail("ev_drop_ch");

    // window response
    if (win.rsp_valid !== exp_rsp_valid) fail("win.rsp_valid");
    else if (exp_rsp_valid) begin
      n_window++;
      if (win.rsp_off !== WinOffW'(exp_rsp_off)) fail("win.rsp_off");
      for (int k = 0; k < 4; k++) begin
        if (win.rsp_smp[k] !== exp_rsp_smp[k])
          fail($sformatf("window sample %0d is %h, expected %h", k, win.rsp_smp[k], exp_rsp_smp[k]
               ));
      end
    end

    // segment reads
    for (int s = 0; s < NumSeg; s++) begin
      bit hit;
      hit = has_slot(SegRd[s] + 1, info);
      if (seg_rd_valid[s] !== hit) fail($sformatf("segment %0d rd_valid", s));
      else if (hit) begin
        seg_word_t want;
        bit known;
        if (s == SegCoef && info.restore) begin
          want  = saved_shadow[info.ch];
          known = saved_shadow_valid[info.ch];
          n_restore++;
        end else begin
          want  = shadow[s][info.ch];
          known = shadow_valid[s][info.ch];
        end
        if (known) begin
          n_seg_check++;
          if (mask_word(s, seg_rd_data[s]) !== want)
            fail($sformatf("segment %0d of channel %0d read another row", s, info.ch));
        end
      end
    end

    // saved-valid flags
    for (int c = 0; c < Channels; c++) begin
      if (mode.saved_valid[c] !== saved_valid[c]) fail($sformatf("saved_valid[%0d]", c));
    end

    // issue
    issue = (phase == 0) && pick_valid && csr.enable[pick_ch] && !pending[pick_ch] &&
        !csr.restart_req[pick_ch];
    if (slot.valid !== issue) fail($sformatf("slot.valid %b, expected %b", slot.valid, issue));
    else if (issue) begin
      slot_t want;
      want = slot.slot;
      want.ch = ChW'(pick_ch);
      want.seq = SeqW'(seq_of[pick_ch]);
      want.init = !ctx_valid[pick_ch] || mode.mode[pick_ch].state == SUP_COLD;
      want.restore = mode.restore[pick_ch];
      want.save = mode.save[pick_ch];
      want.first = first_pend[pick_ch] || mode.first[pick_ch];
      want.mode = mode.mode[pick_ch];
      want.cfg = csr.cfg[pick_ch];
      if (slot.slot !== want) fail($sformatf("descriptor %p, expected %p", slot.slot, want));
    end

    // restarts
    for (int c = 0; c < Channels; c++) begin
      restart_run[c] = pending[c] && !in_flight[c] && !(issue && pick_ch == c);
      if (csr.restart_done[c] !== restart_run[c]) fail($sformatf("restart_done[%0d]", c));
      if (mode.restart[c] !== restart_run[c]) fail($sformatf("mode.restart[%0d]", c));
    end

    // ready at the start of the cycle
    for (int c = 0; c < Channels; c++) begin
      int unsigned need_eff;
      need_eff = need_of[c];
      if (!ctx_valid[c] || mode.mode[c].state == SUP_COLD) begin
        if (restart_need(csr.cfg[c].tim_step) > need_eff)
          need_eff = restart_need(csr.cfg[c].tim_step);
      end
      ready[c] = csr.enable[c] && configured[c] && !in_flight[c] && !pending[c]
          && !csr.restart_req[c] && buffer[c].size() >= need_eff;
    end

    // input stage
    beat_in = s_valid && ready_in;
    in_ch = s_id;
    enabled = in_ch < Channels && csr.enable[in_ch];
    full = enabled && buffer[in_ch].size() >= BufDepth && !restart_run[in_ch];
    accept = beat_in && enabled && !full;
    exp_ev_disabled = beat_in && !enabled;
    exp_ev_overflow = beat_in && enabled && full;
    exp_ev_overflow_ch = in_ch;
    if (beat_in && !enabled) n_disabled++;
    if (beat_in && full) n_overflow++;

    // window requests of this cycle see the buffer before its updates
    exp_rsp_valid = 0;
    if (win.req_valid) begin
      bit window_slot;
      window_slot = has_slot(TWinMid, info);
      if (!window_slot) window_slot = has_slot(TWinOn, info);
      if (window_slot) begin
        exp_rsp_valid = 1;
        exp_rsp_off   = win.req_off;
        for (int k = 0; k < 4; k++) begin
          exp_rsp_smp[k] = buffer[info.ch][win.req_off+k];
        end
      end
    end

    // need report
    need_hit = need.valid && has_slot(TNeed, info);
    need_ch = info.ch;

    // output side
    pop = out_valid && m_ready;
    held = out_valid + skid_valid + read_pend;
    room = held < 2 || (held == 2 && pop);
    read_go = 0;
    read_ch = 0;
    for (int k = 1; k <= Channels; k++) begin
      int unsigned c;
      c = (last_read + k) % Channels;
      if (!read_go && queue[c].size() != 0) begin
        read_go = 1;
        read_ch = c;
      end
    end
    read_go   = read_go && room;
    write_hit = beat.valid && has_slot(TOut, here);
    write_ch  = here.ch;

    // -------------------------------------------------------------------------
    // State updates
    // -------------------------------------------------------------------------
    if (need_hit) begin
      if (need.consumed > buffer[need_ch].size()) fail("consumed more than the buffer holds");
      repeat (need.consumed) void'(buffer[need_ch].pop_front());
      need_of[need_ch] = need.need;
    end

    for (int c = 0; c < Channels; c++) begin
      if (restart_run[c]) begin
        n_restart++;
        buffer[c].delete();
        need_of[c] = restart_need(csr.cfg_shadow[c].tim_step);
        configured[c] = 1;
        ctx_valid[c] = 0;
        seq_of[c] = 0;
        first_pend[c] = 1;
        saved_valid[c] = 0;
        pending[c] = 0;
      end
      if (csr.restart_req[c]) pending[c] = 1;
    end

    if (accept) begin
      buffer[in_ch].push_back(s_data);
      n_accept++;
    end

    if (issue) begin
      issued_t entry;
      entry.ch = pick_ch;
      entry.seq = seq_of[pick_ch];
      entry.init = slot.slot.init;
      entry.restore = slot.slot.restore;
      entry.save = slot.slot.save;
      entry.need = need_of[pick_ch];
      issued[int'(cycle)] = entry;
      in_flight[pick_ch] = 1;
      ctx_valid[pick_ch] = 1;
      first_pend[pick_ch] = 0;
      seq_of[pick_ch]++;
      last_issue = pick_ch;
      n_issue++;
    end

    if (has_slot(TLastWr, info)) in_flight[info.ch] = 0;

    // segment writes
    for (int s = 0; s < NumSeg; s++) begin
      if (seg_wr_valid[s] && has_slot(SegWr[s], info)) begin
        shadow[s][info.ch] = mask_word(s, seg_wr_data[s]);
        shadow_valid[s][info.ch] = 1;
        if (s == SegCoef) coef_hold = mask_word(s, seg_wr_data[s]);
      end
    end
    if (has_slot(TCoefSave, info)) begin
      if ((info.save || info.init) && seg_wr_valid_at_coef) begin
        saved_shadow[info.ch] = coef_hold;
        saved_shadow_valid[info.ch] = 1;
      end
      if (info.save) saved_valid[info.ch] = 1;
      else if (info.init) saved_valid[info.ch] = 0;
    end

    // scheduler pick in phase 3
    pick_valid = 0;
    if (phase == 3) begin
      for (int k = 1; k <= Channels; k++) begin
        int unsigned c;
        c = (last_issue + k) % Channels;
        if (!pick_valid && ready[c]) begin
          pick_valid = 1;
          pick_ch = c;
        end
      end
    end

    // output queues
    exp_ev_drop = 0;
    read_now = read_beat;
    if (read_go) begin
      read_beat = queue[read_ch].pop_front();
      last_read = read_ch;
    end
    if (write_hit) begin
      if (queue[write_ch].size() + (read_go && read_ch == write_ch) >= OutQDepth) begin
        exp_ev_drop = 1;
        exp_ev_drop_ch = write_ch;
        drop_pend[write_ch] = 1;
        n_drop++;
      end else begin
        beat_t stored;
        stored = beat.beat;
        stored.ch = ChW'(write_ch);
        stored.flags.drop = drop_pend[write_ch];
        queue[write_ch].push_back(stored);
        drop_pend[write_ch] = 0;
      end
    end

    if (pop) n_out++;
    if (pop || !out_valid) begin
      if (skid_valid) begin
        out_valid  = 1;
        out_beat   = skid_beat;
        skid_valid = read_pend;
        skid_beat  = read_now;
      end else begin
        out_valid = read_pend;
        out_beat  = read_now;
      end
    end else if (read_pend) begin
      skid_valid = 1;
      skid_beat  = read_now;
    end
    read_pend = read_go;

    if (issued.exists(int'(cycle) - 64)) issued.delete(int'(cycle) - 64);
    phase = (phase + 1) % 4;
    ready_in = 1;
  endtask


  // ---------------------------------------------------------------------------
  // Stimulus for the next cycle
  // ---------------------------------------------------------------------------
  task automatic drive();
    issued_t info;
    int unsigned next;
    next = cycle + 1;

    // input stream, held while not taken
    if (!(s_valid && !s_ready)) begin
      s_valid <= ($urandom_range(0, 99) < in_rate);
      if ($urandom_range(0, 3) == 0) s_id <= ChW'(hot_ch);
      else s_id <= ChW'($urandom_range(0, Channels - 1));
      s_data <= smp_t'($urandom());
    end

    // output backpressure, with long stalls that fill the queues
    if (cycle % 4000 < 1200) m_ready <= ($urandom_range(0, 99) < 2);
    else m_ready <= ($urandom_range(0, 99) < ready_rate);

    // register block: enables, restarts and the configuration copy
    csr.restart_req <= '0;
    for (int c = 0; c < Channels; c++) begin
      if (csr.restart_done[c]) begin
        csr.cfg[c] <= csr.cfg_shadow[c];
        csr.cfg_shadow[c] <= random_cfg();
      end
      if ($urandom_range(0, 19999) == 0) begin
        csr.enable[c] <= !csr.enable[c];
        if (!csr.enable[c]) csr.restart_req[c] <= 1'b1;
      end else if ($urandom_range(0, 7999) == 0) begin
        csr.restart_req[c] <= 1'b1;
      end
    end

    // stand-in units, strobes of the next cycle
    win.req_valid <= 1'b0;
    win.req_off <= WinOffW'($urandom());
    need.valid <= 1'b0;
    need.consumed <= NeedW'($urandom());
    need.need <= NeedW'($urandom());
    beat.valid <= 1'b0;
    beat.beat <= beat_t'({$urandom(), $urandom()});

    cycle = next;
    if (has_slot(TWinMid, info)) begin
      win.req_valid <= 1'b1;
      win.req_off   <= WinOffW'($urandom_range(0, info.need - 4));
    end
    if (has_slot(TWinOn, info)) begin
      win.req_valid <= 1'b1;
      win.req_off   <= WinOffW'(info.need - 4);
    end
    if (has_slot(TNeed, info)) begin
      need.valid <= 1'b1;
      if ($urandom_range(0, 3) == 0) need.consumed <= NeedW'(1);
      else need.consumed <= NeedW'($urandom_range(1, info.need));
      need.need <= NeedW'($urandom_range(4, 12));
    end
    if (has_slot(TOut, info)) begin
      beat_t word;
      word = beat_t'({$urandom(), $urandom()});
      word.flags.drop = 1'b0;
      word.soft_i = SoftW'(info.seq);
      beat.valid <= 1'b1;
      beat.beat  <= word;
    end else if ($urandom_range(0, 15) == 0) begin
      beat.valid <= 1'b1;
    end
    for (int s = 0; s < NumSeg; s++) begin
      seg_wr_data[s] <= random_word();
      if (has_slot(SegWr[s], info)) seg_wr_valid[s] <= ($urandom_range(0, 15) != 0);
      else seg_wr_valid[s] <= ($urandom_range(0, 7) == 0);
    end
    if (has_slot(TSupWr, info)) begin
      mode.mode[info.ch] <= random_mode();
      mode.save[info.ch] <= ($urandom_range(0, 3) == 0);
      mode.restore[info.ch] <= ($urandom_range(0, 3) == 0);
      mode.first[info.ch] <= ($urandom_range(0, 7) == 0);
    end
    cycle = next - 1;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    in_rate = $urandom_range(40, 90);
    ready_rate = $urandom_range(30, 90);
    hot_ch = $urandom_range(0, Channels - 1);
    reset_at = $urandom_range(Cycles / 3, 2 * Cycles / 3);
    reset_len = $urandom_range(1, 6);
    $display("input rate %0d%%, ready rate %0d%%, hot channel %0d, reset at %0d", in_rate,
             ready_rate, hot_ch, reset_at);

    rst_n = 1'b0;
    s_valid = 1'b0;
    s_id = '0;
    s_data = '0;
    m_ready = 1'b0;
    win.req_valid = 1'b0;
    win.req_off = '0;
    need.valid = 1'b0;
    need.consumed = '0;
    need.need = '0;
    beat.valid = 1'b0;
    beat.beat = '0;
    csr.restart_req = '0;
    csr.mf_coef = '0;
    for (int c = 0; c < Channels; c++) begin
      csr.cfg[c] = random_cfg();
      csr.cfg_shadow[c] = random_cfg();
      csr.enable[c] = ($urandom_range(0, 7) != 0);
      mode.mode[c] = random_mode();
      mode.save[c] = 1'b0;
      mode.restore[c] = 1'b0;
      mode.first[c] = 1'b0;
    end
    for (int s = 0; s < NumSeg; s++) begin
      seg_wr_valid[s] = 1'b0;
      seg_wr_data[s]  = '0;
      for (int c = 0; c < Channels; c++) shadow_valid[s][c] = 0;
    end
    for (int c = 0; c < Channels; c++) saved_shadow_valid[c] = 0;
    seg_wr_valid_at_coef = 0;
    cycle = 0;
    reset_model();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // the register block raises a restart for every enabled channel
    csr.restart_req <= csr.enable;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (!rst_n) begin
        if (s_ready !== 1'b0 || m_valid !== 1'b0 || slot.valid !== 1'b0)
          fail("outputs active in reset");
        reset_model();
      end else begin
        step();
      end
      seg_wr_valid_at_coef = seg_wr_valid[SegCoef] && has_slot(TCoefWr, slot_dummy);
      drive();
      if (cycle == reset_at) rst_n <= 1'b0;
      if (cycle == reset_at + reset_len) begin
        rst_n <= 1'b1;
        csr.restart_req <= csr.enable;
      end
    end

    $display("issues %0d, accepted %0d, overflows %0d, disabled %0d, restarts %0d", n_issue,
             n_accept, n_overflow, n_disabled, n_restart);
    $display("windows %0d, segment reads %0d, restores %0d, beats out %0d, drops %0d", n_window,
             n_seg_check, n_restore, n_out, n_drop);
    if (n_issue < 1000 || n_drop == 0 || n_overflow == 0 || n_restart < 16 || n_restore == 0)
      fail("stimulus did not reach every case");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
