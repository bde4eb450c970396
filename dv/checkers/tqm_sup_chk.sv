// =============================================================================
// tqm_sup_chk.sv : sequencer interface and mode assertions
// =============================================================================

module tqm_sup_chk
  import tqm_pkg::*;
  import tqm_sup_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_valid,
    input logic                     slot_init,
    input logic                     gate_valid,
    input logic                     gate_freeze,
    input logic                     rd_valid,
    input logic       [SupCtxW-1:0] rd_data,
    input logic                     beat_valid,
    input logic                     st_valid,
    input sup_state_e               st_state,
    input logic                     ev_lock,
    input logic                     ev_lock_loss,
    input logic                     ev_warm,
    input logic                     ev_cold,
    input logic                     ev_diverge,
    input logic                     wr_valid,
    input logic       [SupCtxW-1:0] wr_data,
    input logic                     met_valid,
    input corr_t                    band_corr,
    input logic       [       31:0] car_freq,
    input mode_t      [  NumCh-1:0] mode,
    input logic       [  NumCh-1:0] save,
    input logic       [  NumCh-1:0] restore,
    input logic       [  NumCh-1:0] first
);

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  a_beat_at_tout :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TOut beat_valid);

  a_status_at_twr :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> ##TSupWr (st_valid && wr_valid));

  // ---------------------------------------------------------------------------
  // Count of a frozen symbol
  // ---------------------------------------------------------------------------
  // A frozen symbol writes back the count it read, or 0 on a change of state
  sup_ctx_t written;
  sup_ctx_t read_back;

  assign written   = sup_ctx_t'(wr_data);
  assign read_back = sup_ctx_t'(rd_data);

  localparam int unsigned GateAge = TSupWr - TGate;
  localparam int unsigned ReadAge = TSupWr - TSupRd - 1;

  logic   [GateAge-1:0] frozen_age_q;
  logic   [ TSupWr-1:0] init_age_q;
  logic   [ReadAge-1:0] read_age_q;
  timer_t               timer_age_q  [ReadAge];

  always_ff @(posedge clk) begin
    frozen_age_q   <= {frozen_age_q[GateAge-2:0], gate_valid && gate_freeze};
    init_age_q     <= {init_age_q[TSupWr-2:0], slot_valid && slot_init};
    read_age_q     <= {read_age_q[ReadAge-2:0], rd_valid};
    timer_age_q[0] <= read_back.timer;
    for (int k = 1; k < ReadAge; k++) timer_age_q[k] <= timer_age_q[k-1];
  end

  a_timer_paused :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && frozen_age_q[GateAge-1] && read_age_q[ReadAge-1] && !init_age_q[TSupWr-1]
      |-> written.timer == '0 || written.timer == timer_age_q[ReadAge-1]);

  // ---------------------------------------------------------------------------
  // Band-edge check of the metrics, written for the next symbol
  // ---------------------------------------------------------------------------
  // round(256 cos(2 pi k / 64)) for k = 0 to 16
  // verilog_format: off
  localparam longint UnitCos[17] = '{256, 255, 251, 245, 237, 226, 213, 198, 181, 162, 142, 121,
                                     98, 74, 50, 25, 0};
  // verilog_format: on

  longint turn;
  longint turn_step;
  longint turn_cos;
  longint turn_sin;
  longint band_vi;
  longint band_vq;
  logic   band_ref;

  always_comb begin
    turn      = (longint'($signed(car_freq)) + (longint'(1) << 26)) >>> 27;
    turn_step = (turn < 0) ? -turn : turn;
    turn_cos  = UnitCos[turn_step];
    turn_sin  = (turn < 0) ? -UnitCos[16-turn_step] : UnitCos[16-turn_step];
    band_vi   = longint'(band_corr.i) * turn_cos + longint'(band_corr.q) * turn_sin;
    band_vq   = longint'(band_corr.q) * turn_cos - longint'(band_corr.i) * turn_sin;
    band_ref  = 256 * ((band_vq < 0) ? -band_vq : band_vq) <= 106 * band_vi;
  end

  a_band_of_metrics :
  assert property (@(posedge clk) disable iff (!rst_n)
      met_valid |-> ##(TSupWr - TMet) written.band == $past(
      band_ref, TSupWr - TMet
  ));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_events_with_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_lock || ev_lock_loss || ev_warm || ev_cold || ev_diverge) |-> st_valid);

  a_lock_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_lock && ev_lock_loss));

  a_reacquire_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_warm && ev_cold));

  a_lock_enters_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock |-> st_state == SUP_LOCKED);

  a_warm_enters_warm :
  assert property (@(posedge clk) disable iff (!rst_n) ev_warm |-> st_state == SUP_WARM);

  a_cold_enters_cold :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cold |-> st_state == SUP_COLD);

  a_diverge_goes_cold :
  assert property (@(posedge clk) disable iff (!rst_n) ev_diverge |-> ev_cold);

  // ---------------------------------------------------------------------------
  // Modes of every channel
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCh; c++) begin : g_ch
    a_state_defined :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode[c].state inside {SUP_OFF, SUP_ACQUIRE, SUP_TRACK, SUP_LOCKED, SUP_WARM, SUP_COLD});

    a_dfe_when_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode[c].dfe_on == (mode[c].state inside {SUP_ACQUIRE, SUP_TRACK, SUP_LOCKED, SUP_WARM}));

    a_fine_when_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode[c].state inside {SUP_LOCKED, SUP_WARM} |-> mode[c].fine);

    a_cold_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode[c].state == SUP_COLD |-> mode[c].eq_mode == EQ_HOLD && mode[c].car_mode == CAR_HOLD);

    a_restore_enters_warm :
    assert property (@(posedge clk) disable iff (!rst_n) restore[c] |-> mode[c].state == SUP_WARM);

    a_save_while_locked :
    assert property (@(posedge clk) disable iff (!rst_n) save[c] |-> mode[c].state == SUP_LOCKED);

    a_save_not_restore :
    assert property (@(posedge clk) disable iff (!rst_n) !(save[c] && restore[c]));

    a_reseed_ends_freeze :
    assert property (@(posedge clk) disable iff (!rst_n) mode[c].reseed |-> !mode[c].freeze);

    a_first_on_reacquire :
    assert property (@(posedge clk) disable iff (!rst_n)
        first[c] |-> mode[c].state inside {SUP_WARM, SUP_COLD});
  end

endmodule

bind tqm_sup tqm_sup_chk u_sup_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_valid  (slot.valid),
    .slot_init   (slot.slot.init),
    .gate_valid  (gate.valid),
    .gate_freeze (gate.gate.freeze),
    .rd_valid    (seg.rd_valid),
    .rd_data     (seg.rd_data),
    .beat_valid  (beat.valid),
    .st_valid    (csr.st_valid),
    .st_state    (csr.st_state),
    .ev_lock     (csr.ev_lock),
    .ev_lock_loss(csr.ev_lock_loss),
    .ev_warm     (csr.ev_warm),
    .ev_cold     (csr.ev_cold),
    .ev_diverge  (csr.ev_diverge),
    .wr_valid    (seg.wr_valid),
    .wr_data     (seg.wr_data),
    .met_valid   (met.valid),
    .band_corr   (met.band_corr),
    .car_freq    (met.car_freq),
    .mode        (mode.mode),
    .save        (mode.save),
    .restore     (mode.restore),
    .first       (mode.first)
);
