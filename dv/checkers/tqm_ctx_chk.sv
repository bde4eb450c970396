// =============================================================================
// tqm_ctx_chk.sv : context unit assertions
// =============================================================================

module tqm_ctx_chk
  import tqm_pkg::*;
#(
    parameter int unsigned Channels = NumCh,
    parameter int unsigned TimW = 8,
    parameter int unsigned LineW = 8,
    parameter int unsigned AgcW = 8,
    parameter int unsigned EqW = 8,
    parameter int unsigned EqLineW = 8,
    parameter int unsigned CoefRowW = 8,
    parameter int unsigned CarW = 8,
    parameter int unsigned SlcW = 8,
    parameter int unsigned SupW = 8,
    localparam int unsigned SegBits  = TimW + AgcW + EqW + CoefRowW + CarW + SlcW + SupW + LineW
                                       + EqLineW
) (
    input logic                                       clk,
    input logic                                       rst_n,
    // streams
    input logic                                       s_valid,
    input logic                                       s_ready,
    input logic        [          2*InW-1:0]          s_data,
    input logic        [            ChW-1:0]          s_id,
    input logic                                       m_valid,
    input logic                                       m_ready,
    input logic        [       OutDataW-1:0]          m_data,
    // issue
    input logic                                       slot_valid,
    input slot_t                                      slot,
    input logic        [       Channels-1:0]          restart_run,
    input logic        [       Channels-1:0]          saved_valid,
    // sample buffer
    input logic                                       accept,
    input logic        [            ChW-1:0]          accept_ch,
    input logic                                       need_hit,
    input logic        [            ChW-1:0]          need_ch,
    input logic        [          NeedW-1:0]          need_consumed,
    input logic signed [           BalW-1:0]          balance      [Channels],
    // segment RAM ports, in the order TIM, AGC, EQ, CAR, SLC, SUP, TIM line, EQ line
    input logic        [                7:0]          seg_rd_en,
    input logic        [                7:0]          seg_wr_en,
    input logic        [                7:0][ChW-1:0] seg_wr_row,
    input logic                                       coef_rd_en,
    input logic                                       coef_wr_en,
    input logic        [              ChW:0]          coef_wr_row,
    // segment ports of the units, in the order TIM, AGC, EQ, COEF, CAR, SLC, SUP,
    // TIM line, EQ line from bit 0 up
    input logic        [                8:0]          port_rd_valid,
    input logic        [        SegBits-1:0]          port_rd_data,
    input logic        [                8:0]          port_wr_valid,
    input logic        [        SegBits-1:0]          port_wr_data,
    // output queues
    input logic                                       beat_write,
    input logic        [            ChW-1:0]          beat_ch,
    input logic        [$clog2(OutQDepth):0]          queue_count  [Channels]
);

  localparam int unsigned RecLen = TLastWr + 1;
  localparam int unsigned NumSeg = 8;
  localparam int unsigned SegRd[NumSeg] = '{
      TTimRd,
      TAgcRd,
      TEqRd,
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
      TCarWr,
      TSlcWr,
      TSupWr,
      TLineWr,
      TEqLineWr
  };
  // CAR fills macros because its row holds the detector states
  localparam bit SegRam[NumSeg] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1};

  // ---------------------------------------------------------------------------
  // Static timeline rules
  // ---------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < NumSeg; s++) begin
      if (SegRam[s] && slot_phase(SegRd[s]) == slot_phase(SegWr[s]))
        $error("segment %0d reads and writes on the same slot phase", s);
    end
    if (slot_phase(TCoefRd) == slot_phase(TCoefWr) || slot_phase(TCoefRd) == slot_phase(TCoefSave))
      $error("COEF reads and writes on the same slot phase");
  end

  // ---------------------------------------------------------------------------
  // Own issue record, one entry per cycle
  // ---------------------------------------------------------------------------
  logic rec_valid[RecLen];
  logic [ChW-1:0] rec_ch[RecLen];
  logic [SeqW-1:0] rec_seq[RecLen];
  logic rec_save[RecLen];
  logic rec_init[RecLen];
  logic rec_restore[RecLen];
  logic valid_q[RecLen];
  logic [ChW-1:0] ch_q[RecLen];
  logic [SeqW-1:0] seq_q[RecLen];
  logic save_q[RecLen];
  logic init_q[RecLen];
  logic restore_q[RecLen];

  always_comb begin
    rec_valid = valid_q;
    rec_ch = ch_q;
    rec_seq = seq_q;
    rec_save = save_q;
    rec_init = init_q;
    rec_restore = restore_q;
    rec_valid[0] = slot_valid;
    rec_ch[0] = slot.ch;
    rec_seq[0] = slot.seq;
    rec_save[0] = slot.save;
    rec_init[0] = slot.init;
    rec_restore[0] = slot.restore;
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k < RecLen; k++) begin
      valid_q[k] <= rst_n && rec_valid[k-1];
      ch_q[k] <= rec_ch[k-1];
      seq_q[k] <= rec_seq[k-1];
      save_q[k] <= rec_save[k-1];
      init_q[k] <= rec_init[k-1];
      restore_q[k] <= rec_restore[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ) && $stable(
      s_id
  ));

  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_ready && !m_valid && !slot_valid);

  // ---------------------------------------------------------------------------
  // Issue spacing
  // ---------------------------------------------------------------------------
  int unsigned since_issue[Channels];

  always_ff @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      if (!rst_n) since_issue[c] <= LWb;
      else if (slot_valid && slot.ch == ChW'(c)) since_issue[c] <= 1;
      else if (since_issue[c] < LWb) since_issue[c] <= since_issue[c] + 1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> since_issue[slot.ch] >= LWb);

  logic [PhaseW-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  a_issue_phase :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> phase_q == '0);

  a_issue_channel :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> 32'(slot.ch) < Channels);

  a_restart_idle :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> !restart_run[slot.ch]);

  // ---------------------------------------------------------------------------
  // Context isolation, write rows and RAM phases
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NumSeg; s++) begin : g_seg
    a_write_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      seg_wr_en[s] |-> rec_valid[SegWr[s]] && seg_wr_row[s] == rec_ch[SegWr[s]]);

    if (SegRam[s]) begin : g_ram
      a_ram_phase :
      assert property (@(posedge clk) disable iff (!rst_n) !(seg_rd_en[s] && seg_wr_en[s]));
    end
  end

  a_coef_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_wr_en |-> (rec_valid[TCoefWr] && coef_wr_row == {1'b0, rec_ch[TCoefWr]})
      || (rec_valid[TCoefSave] && (rec_save[TCoefSave] || rec_init[TCoefSave])
        && coef_wr_row == (ChW + 1)'(Channels) + (ChW + 1)'(rec_ch[TCoefSave])));

  a_coef_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !(coef_rd_en && coef_wr_en));

  // ---------------------------------------------------------------------------
  // Segment ports, own channel's last write
  // ---------------------------------------------------------------------------
  localparam int unsigned NumPort = 9;
  localparam int unsigned PortCoef = 3;
  localparam int unsigned PortW[NumPort] = '{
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
  localparam int unsigned PortRd[NumPort] = '{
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
  localparam int unsigned PortWr[NumPort] = '{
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

  function automatic int unsigned port_offset(input int unsigned port);
    int unsigned offset = 0;
    for (int p = 0; p < port; p++) offset += PortW[p];
    return offset;
  endfunction

  function automatic int unsigned widest_port();
    int unsigned width = 1;
    for (int p = 0; p < NumPort; p++) if (PortW[p] > width) width = PortW[p];
    return width;
  endfunction

  localparam int unsigned MaxW = widest_port();

  logic [MaxW-1:0] rd_data[NumPort];
  logic [MaxW-1:0] wr_data[NumPort];

  for (genvar p = 0; p < NumPort; p++) begin : g_port_data
    assign rd_data[p] = MaxW'(port_rd_data[port_offset(p)+:PortW[p]]);
    assign wr_data[p] = MaxW'(port_wr_data[port_offset(p)+:PortW[p]]);
  end

  // Known flags clear at reset, while the proof carries the rows across it
  logic [MaxW-1:0] shadow_q[Channels][NumPort];
  logic shadow_known_q[Channels][NumPort];
  logic [MaxW-1:0] saved_row_q[Channels];
  logic saved_row_known_q[Channels];
  logic saved_flag_q[Channels];
  logic coef_written_q;
  logic [ChW-1:0] wr_ch;
  logic [ChW-1:0] save_ch;

  assign save_ch = rec_ch[TCoefSave];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        for (int p = 0; p < NumPort; p++) shadow_known_q[c][p] <= 1'b0;
        saved_row_known_q[c] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPort; p++) begin
        wr_ch = rec_ch[PortWr[p]];
        if (rec_valid[PortWr[p]] && port_wr_valid[p] && 32'(wr_ch) < Channels) begin
          shadow_q[wr_ch][p] <= wr_data[p];
          shadow_known_q[wr_ch][p] <= 1'b1;
        end
      end
      if (rec_valid[TCoefSave] && (rec_save[TCoefSave] || rec_init[TCoefSave]) && coef_written_q
          && 32'(save_ch) < Channels) begin
        saved_row_q[save_ch] <= shadow_q[save_ch][PortCoef];
        saved_row_known_q[save_ch] <= 1'b1;
      end
    end
    coef_written_q <= rst_n && rec_valid[TCoefWr] && port_wr_valid[PortCoef];
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      if (!rst_n) saved_flag_q[c] <= 1'b0;
      else if (restart_run[c]) saved_flag_q[c] <= 1'b0;
      else if (rec_valid[TCoefSave] && save_ch == ChW'(c) && rec_save[TCoefSave])
        saved_flag_q[c] <= 1'b1;
      else if (rec_valid[TCoefSave] && save_ch == ChW'(c) && rec_init[TCoefSave])
        saved_flag_q[c] <= 1'b0;
    end
  end

  logic [MaxW-1:0] read_want[NumPort];
  logic read_known[NumPort];

  always_comb begin
    for (int p = 0; p < NumPort; p++) begin
      logic [ChW-1:0] read_ch;
      read_ch = rec_ch[PortRd[p]+1];
      read_want[p] = '0;
      read_known[p] = 1'b0;
      if (32'(read_ch) < Channels) begin
        if (p == PortCoef && rec_restore[PortRd[p]+1]) begin
          read_want[p]  = saved_row_q[read_ch];
          read_known[p] = saved_row_known_q[read_ch];
        end else begin
          read_want[p]  = shadow_q[read_ch][p];
          read_known[p] = shadow_known_q[read_ch][p];
        end
      end
    end
  end

  // A read valid is held low in reset. The reset term also covers an edge at
  // which a one-cycle reset ends, where the disable condition is already off.
  for (genvar p = 0; p < NumPort; p++) begin : g_port
    a_read_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rd_valid[p] == (rec_valid[PortRd[p]+1] && rst_n));

    a_read_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[PortRd[p]+1] && rst_n && read_known[p] |-> rd_data[p] == read_want[p]);
  end

  for (genvar c = 0; c < Channels; c++) begin : g_saved
    a_saved_valid :
    assert property (@(posedge clk) disable iff (!rst_n) saved_valid[c] == saved_flag_q[c]);
  end

  // ---------------------------------------------------------------------------
  // Balance and sample conservation
  // ---------------------------------------------------------------------------
  longint unsigned accepted[Channels];
  longint unsigned consumed[Channels];
  longint unsigned flushed[Channels];
  logic counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted <= 1'b0;
      for (int c = 0; c < Channels; c++) begin
        accepted[c] <= 0;
        consumed[c] <= 0;
        flushed[c]  <= 0;
      end
    end else begin
      counted <= 1'b1;
      for (int c = 0; c < Channels; c++) begin
        if (accept && accept_ch == ChW'(c)) accepted[c] <= accepted[c] + 1;
        if (need_hit && need_ch == ChW'(c)) consumed[c] <= consumed[c] + need_consumed;
        if (restart_run[c]) flushed[c] <= flushed[c] + longint'(balance[c]);
      end
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_balance
    a_balance_range :
    assert property (@(posedge clk) disable iff (!rst_n) balance[c] >= 0 && balance[c] <= $signed(
        BalW'(BufDepth)
    ));

    a_conservation :
    assert property (@(posedge clk) disable iff (!rst_n)
      counted |-> accepted[c] == consumed[c] + longint'(balance[c]) + flushed[c]);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[c]) <= OutQDepth);
  end

  // ---------------------------------------------------------------------------
  // Output order per channel
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [SeqW-1:0] seq;
    int unsigned     epoch;
  } queued_t;

  queued_t queued[Channels][$];
  int unsigned epoch[Channels];
  logic [SeqW-1:0] last_seq[Channels];
  int unsigned last_epoch[Channels];
  bit seen[Channels];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        queued[c].delete();
        seen[c]  = 0;
        epoch[c] = 0;
      end
    end else begin
      if (m_valid && m_ready) begin
        beat_t   out;
        queued_t head;
        out = beat_t'(m_data);
        if (32'(out.ch) >= Channels || queued[out.ch].size() == 0) begin
          $error("output beat of channel %0d was never queued", out.ch);
        end else begin
          head = queued[out.ch].pop_front();
          if (seen[out.ch] && head.epoch == last_epoch[out.ch] && !out.flags.drop
              && head.seq != last_seq[out.ch] + 1'b1)
            $error("channel %0d beat seq %0d follows %0d", out.ch, head.seq, last_seq[out.ch]);
          seen[out.ch] = 1;
          last_seq[out.ch] = head.seq;
          last_epoch[out.ch] = head.epoch;
        end
      end
      for (int c = 0; c < Channels; c++) begin
        if (restart_run[c]) epoch[c]++;
      end
      if (beat_write) begin
        queued_t entry;
        entry.seq   = rec_seq[TOut];
        entry.epoch = epoch[beat_ch];
        if (!rec_valid[TOut] || rec_ch[TOut] != beat_ch) $error("beat queued without its slot");
        queued[beat_ch].push_back(entry);
      end
    end
  end

endmodule

bind tqm_ctx tqm_ctx_chk #(
    .Channels(Channels),
    .TimW    (TimW),
    .LineW   (LineW),
    .AgcW    (AgcW),
    .EqW     (EqW),
    .EqLineW (EqLineW),
    .CoefRowW(CoefRowW),
    .CarW    (CarW),
    .SlcW    (SlcW),
    .SupW    (SupW)
) u_tqm_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .s_id(s_id),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .slot_valid(issue_valid),
    .slot(issue_slot),
    .restart_run(restart_run),
    .saved_valid(saved_valid),
    .accept(u_in.accept),
    .accept_ch(s_id),
    .need_hit(u_in.need_hit),
    .need_ch(u_in.need_ch),
    .need_consumed(u_in.need_consumed),
    .balance(u_in.balance_q),
    .seg_rd_en({
      u_store.u_eq_line.u_ram.rd_en,
      u_store.u_line.u_ram.rd_en,
      u_store.u_sup.u_ram.rd_en,
      u_store.u_slc.u_ram.rd_en,
      u_store.u_car.u_ram.rd_en,
      u_store.u_eq.u_ram.rd_en,
      u_store.u_agc.u_ram.rd_en,
      u_store.u_tim.u_ram.rd_en
    }),
    .seg_wr_en({
      u_store.u_eq_line.u_ram.wr_en,
      u_store.u_line.u_ram.wr_en,
      u_store.u_sup.u_ram.wr_en,
      u_store.u_slc.u_ram.wr_en,
      u_store.u_car.u_ram.wr_en,
      u_store.u_eq.u_ram.wr_en,
      u_store.u_agc.u_ram.wr_en,
      u_store.u_tim.u_ram.wr_en
    }),
    .seg_wr_row({
      u_store.u_eq_line.u_ram.wr_addr,
      u_store.u_line.u_ram.wr_addr,
      u_store.u_sup.u_ram.wr_addr,
      u_store.u_slc.u_ram.wr_addr,
      u_store.u_car.u_ram.wr_addr,
      u_store.u_eq.u_ram.wr_addr,
      u_store.u_agc.u_ram.wr_addr,
      u_store.u_tim.u_ram.wr_addr
    }),
    .coef_rd_en(u_store.u_coef.rd_en),
    .coef_wr_en(u_store.u_coef.wr_en),
    .coef_wr_row(u_store.u_coef.wr_addr),
    .port_rd_valid({
      seg_eq_line.rd_valid,
      seg_line.rd_valid,
      seg_sup.rd_valid,
      seg_slc.rd_valid,
      seg_car.rd_valid,
      seg_coef.rd_valid,
      seg_eq.rd_valid,
      seg_agc.rd_valid,
      seg_tim.rd_valid
    }),
    .port_rd_data({
      seg_eq_line.rd_data,
      seg_line.rd_data,
      seg_sup.rd_data,
      seg_slc.rd_data,
      seg_car.rd_data,
      seg_coef.rd_data,
      seg_eq.rd_data,
      seg_agc.rd_data,
      seg_tim.rd_data
    }),
    .port_wr_valid({
      seg_eq_line.wr_valid,
      seg_line.wr_valid,
      seg_sup.wr_valid,
      seg_slc.wr_valid,
      seg_car.wr_valid,
      seg_coef.wr_valid,
      seg_eq.wr_valid,
      seg_agc.wr_valid,
      seg_tim.wr_valid
    }),
    .port_wr_data({
      seg_eq_line.wr_data,
      seg_line.wr_data,
      seg_sup.wr_data,
      seg_slc.wr_data,
      seg_car.wr_data,
      seg_coef.wr_data,
      seg_eq.wr_data,
      seg_agc.wr_data,
      seg_tim.wr_data
    }),
    .beat_write(u_outq.do_write),
    .beat_ch(u_outq.wr_ch),
    .queue_count(u_outq.count_q)
);
