// =============================================================================
// tqm_ctx_sched.sv : slot scheduler, descriptor and restart
// =============================================================================

module tqm_ctx_sched
  import tqm_pkg::*;
  import tqm_ctx_pkg::*;
#(
    parameter int unsigned Channels = NumCh
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic  [  PhaseW-1:0] phase,
    input  rec_t  [RecDepth-1:0] hist,
    input  logic  [   NumCh-1:0] enable,
    input  logic  [   NumCh-1:0] restart_req,
    input  cfg_t  [   NumCh-1:0] cfg,
    input  mode_t [   NumCh-1:0] mode,
    input  logic  [   NumCh-1:0] mode_save,
    input  logic  [   NumCh-1:0] mode_restore,
    input  logic  [   NumCh-1:0] mode_first,
    input  logic  [Channels-1:0] sample_ok,
    output logic  [Channels-1:0] init_next,
    output logic                 issue_valid,
    output slot_t                issue_slot,
    output logic  [Channels-1:0] restart_due,
    output logic  [Channels-1:0] restart_run
);

  localparam int unsigned LastIdx = rec_index(TLastWr);

  logic [PhaseW-1:0] phase_q;
  logic [Channels-1:0] configured_q;
  logic [Channels-1:0] ctx_valid_q;
  logic [Channels-1:0] in_flight_q;
  logic [Channels-1:0] pending_q;
  logic [Channels-1:0] first_q;
  logic [SeqW-1:0] seq_q[Channels];
  logic [ChW-1:0] last_q;
  logic pick_valid_q;
  logic [ChW-1:0] pick_ch_q;
  logic issue_ready;

  logic [Channels-1:0] ready;
  logic pick_found;
  logic [ChW-1:0] pick_ch;
  logic flight_end;
  logic [ChW-1:0] flight_end_ch;

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  assign phase = phase_q;

  // ---------------------------------------------------------------------------
  // Ready and round-robin pick
  // ---------------------------------------------------------------------------
  // A restart request masks the channel in the cycle it arrives, so a channel
  // that is enabled again never runs a slot on its old context.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      init_next[c] = ~ctx_valid_q[c] | (mode[c].state == SUP_COLD);
      ready[c] = enable[c] & configured_q[c] & ~in_flight_q[c] & ~pending_q[c] &
                 ~restart_req[c] & sample_ok[c];
    end
  end

  // Round robin as two priority picks, above the last channel and then from
  // the bottom, so the search is a tree rather than a rotating chain.
  logic [Channels-1:0] ready_above;
  logic [Channels-1:0] pick_first;
  logic [Channels-1:0] pick_mask;

  always_comb begin
    for (int c = 0; c < Channels; c++) ready_above[c] = ready[c] && ChW'(c) > last_q;
    pick_found = |ready;
    pick_mask  = (|ready_above) ? ready_above : ready;
    pick_ch    = '0;
    for (int c = 0; c < Channels; c++) begin
      pick_first[c] = pick_mask[c];
      for (int lower = 0; lower < c; lower++) pick_first[c] = pick_first[c] & ~pick_mask[lower];
      if (pick_first[c]) pick_ch = pick_ch | ChW'(c);
    end
  end

  // The pick is registered in phase 3 to keep the arbiter off the descriptor
  // path. The issue is cancelled if the channel was disabled meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_ch_q <= '0;
    end else if (phase_q == PhaseW'(SlotCycles - 1)) begin
      pick_valid_q <= pick_found;
      pick_ch_q <= pick_ch;
    end else begin
      pick_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue and descriptor
  // ---------------------------------------------------------------------------
  assign issue_ready = pick_valid_q && (phase_q == '0) && enable[pick_ch_q] &&
                       !pending_q[pick_ch_q] && !restart_req[pick_ch_q];
  assign issue_valid = rst_n && issue_ready;

  always_comb begin
    issue_slot = '0;
    issue_slot.ch = pick_ch_q;
    issue_slot.seq = seq_q[pick_ch_q];
    issue_slot.init = init_next[pick_ch_q];
    issue_slot.restore = mode_restore[pick_ch_q];
    issue_slot.save = mode_save[pick_ch_q];
    issue_slot.first = first_q[pick_ch_q] | mode_first[pick_ch_q];
    issue_slot.mode = mode[pick_ch_q];
    issue_slot.cfg = cfg[pick_ch_q];
  end

  // ---------------------------------------------------------------------------
  // Restart
  // ---------------------------------------------------------------------------
  // A restart is due before its reset gate, for the counters of the input
  // stage, which have their own reset. The reset input then stays off their
  // adders and the issue fan-out stays off the reset gate.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      restart_due[c] = pending_q[c] & ~in_flight_q[c] & ~(issue_ready && pick_ch_q == ChW'(c));
      restart_run[c] = rst_n & restart_due[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Channel flags
  // ---------------------------------------------------------------------------
  assign flight_end = (phase_q == slot_phase(TLastWr)) && hist[LastIdx].valid;
  assign flight_end_ch = hist[LastIdx].ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      configured_q <= '0;
      ctx_valid_q <= '0;
      in_flight_q <= '0;
      pending_q <= '0;
      first_q <= '0;
      last_q <= ChW'(Channels - 1);
      for (int c = 0; c < Channels; c++) seq_q[c] <= '0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        pending_q[c] <= restart_req[c] | (pending_q[c] & ~restart_run[c]);

        if (restart_run[c]) begin
          configured_q[c] <= 1'b1;
          ctx_valid_q[c] <= 1'b0;
          first_q[c] <= 1'b1;
          seq_q[c] <= '0;
        end else if (issue_valid && pick_ch_q == ChW'(c)) begin
          ctx_valid_q[c] <= 1'b1;
          first_q[c] <= 1'b0;
          seq_q[c] <= seq_q[c] + 1'b1;
        end

        if (issue_valid && pick_ch_q == ChW'(c)) in_flight_q[c] <= 1'b1;
        else if (flight_end && flight_end_ch == ChW'(c)) in_flight_q[c] <= 1'b0;
      end

      if (issue_valid) last_q <= pick_ch_q;
    end
  end

endmodule
