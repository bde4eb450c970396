// =============================================================================
// tqm_agc_chk.sv : gain control interface assertions
// =============================================================================

module tqm_agc_chk
  import tqm_pkg::*;
  import tqm_agc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                slot_valid,
    input logic                slot_reseed,
    input logic                slot_init,
    input logic  [AgcCtxW-1:0] rd_data,
    input logic                interp_valid,
    input pair_t               interp_pair,
    input logic                mf_valid,
    input logic                gate_valid,
    input gate_t               gate,
    input logic                scaled_valid,
    input corr_t               band_corr,
    input logic                wr_valid,
    input logic  [AgcCtxW-1:0] wr_data
);

  agc_ctx_t written;
  agc_ctx_t read_back;

  assign written   = agc_ctx_t'(wr_data);
  assign read_back = agc_ctx_t'(rd_data);

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  a_interp_at_tinterp :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TInterp interp_valid);

  a_gate_at_tgate :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TGate gate_valid);

  a_mf_at_tmf :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TMf mf_valid);

  a_scaled_after_mf :
  assert property (@(posedge clk) disable iff (!rst_n) mf_valid |-> ##(TAgcOut-TMf) scaled_valid);

  a_write_at_twr :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TAgcWr wr_valid);


  // ---------------------------------------------------------------------------
  // Gate and context
  // ---------------------------------------------------------------------------
  a_reseed_no_impulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && slot_reseed |-> ##TGate !gate.impulse);

  a_reseed_takes_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && slot_reseed |-> ##TAgcWr written.plong == written.pshort);

  a_corr_of_written :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TMet band_corr == $past(
      written.corr, TMet - TAgcWr
  ));

  a_on_of_interp :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> ##TAgcWr written.prev_on == $past(
      interp_pair.on, TAgcWr - TInterp
  ));

  // A frozen slot writes back the average that it read
  localparam int unsigned ReadAge = TAgcWr - TAgcRd - 1;

  a_corr_held_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_init ##TGate gate_valid && gate.freeze
      |-> ##(TAgcWr - TGate) written.corr == $past(
      read_back.corr, ReadAge
  ));

  a_impulse_freezes :
  assert property (@(posedge clk) disable iff (!rst_n) gate_valid && gate.impulse |-> gate.freeze);

  a_gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> written.gain >= GainMin);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> written.armed <= ArmCount);

endmodule

bind tqm_agc tqm_agc_chk u_agc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_valid  (slot.valid),
    .slot_reseed (slot.slot.mode.reseed),
    .slot_init   (slot.slot.init),
    .rd_data     (seg.rd_data),
    .interp_valid(interp.valid),
    .interp_pair (interp.pair),
    .mf_valid    (mf.valid),
    .gate_valid  (gate.valid),
    .gate        (gate.gate),
    .scaled_valid(scaled.valid),
    .band_corr   (met.band_corr),
    .wr_valid    (seg.wr_valid),
    .wr_data     (seg.wr_data)
);
