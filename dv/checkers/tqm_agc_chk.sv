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
    input logic                interp_valid,
    input logic                mf_valid,
    input logic                gate_valid,
    input gate_t               gate,
    input logic                scaled_valid,
    input logic  [  BandW-1:0] band_hi,
    input logic  [  BandW-1:0] band_lo,
    input logic                wr_valid,
    input logic  [AgcCtxW-1:0] wr_data
);

  agc_ctx_t written;

  assign written = agc_ctx_t'(wr_data);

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

  a_band_of_written :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##TMet {band_hi, band_lo} == $past(
      {written.bhi, written.blo}, TMet - TAgcWr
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
    .interp_valid(interp.valid),
    .mf_valid    (mf.valid),
    .gate_valid  (gate.valid),
    .gate        (gate.gate),
    .scaled_valid(scaled.valid),
    .band_hi     (met.band_hi),
    .band_lo     (met.band_lo),
    .wr_valid    (seg.wr_valid),
    .wr_data     (seg.wr_data)
);
