// =============================================================================
// tqm_snap.sv : constellation and tap snapshot buffer
// =============================================================================

module tqm_snap
  import tqm_pkg::*;
  import tqm_eq_pkg::*;
#(
    parameter int unsigned Symbols = 32
) (
    input  logic    clk,
    input  logic    rst_n,
    tqm_slot_if.dst slot,
    input  logic    coef_valid,
    input  logic [CoefRowW-1:0] coef_row,
    tqm_beat_if.dst beat,
    tqm_snap_if.snap ctl
);

  // verilog_format: off
  localparam int unsigned Taps   = FfeTaps + DfeTaps;
  localparam int unsigned Words  = Taps + Symbols;
  localparam int unsigned CountW = 6;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Channel of the slot at the coefficient write
  // ---------------------------------------------------------------------------
  logic [TCoefWr-1:0][ChW-1:0] ch_q;

  always_ff @(posedge clk) begin
    ch_q[0] <= slot.slot.ch;
    for (int stage = 1; stage < TCoefWr; stage++) ch_q[stage] <= ch_q[stage-1];
  end

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SnapIdle,
    SnapTaps,
    SnapSymbols
  } snap_state_e;

  snap_state_e              state_q;
  logic        [   ChW-1:0] target_q;
  logic        [CountW-1:0] count_q;
  logic                     take_taps;
  logic                     take_symbol;
  logic                     take_last;
  coef_row_t                row;

  assign row         = coef_row_t'(coef_row);
  assign take_taps   = state_q == SnapTaps && coef_valid && ch_q[TCoefWr-1] == target_q;
  assign take_symbol = state_q == SnapSymbols && beat.valid && beat.beat.ch == target_q;
  assign take_last   = take_symbol && count_q == CountW'(Symbols - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= SnapIdle;
      target_q <= '0;
      count_q  <= '0;
    end else begin
      case (state_q)
        SnapIdle: begin
          if (ctl.start) begin
            state_q  <= SnapTaps;
            target_q <= ctl.ch;
            count_q  <= '0;
          end
        end
        SnapTaps: begin
          if (take_taps) state_q <= SnapSymbols;
        end
        SnapSymbols: begin
          if (take_symbol) count_q <= count_q + 1'b1;
          if (take_last) state_q <= SnapIdle;
        end
        default: state_q <= SnapIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer, taps first then symbols
  // ---------------------------------------------------------------------------
  // Each tap word holds the filter coefficient, Q in 31:16 and I in 15:0.
  logic [Words-1:0][31:0] buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_q <= '0;
    end else if (take_taps) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        buffer_q[tap] <= {row.ffe[tap].q[CoefW-1-:16], row.ffe[tap].i[CoefW-1-:16]};
      end
      for (int tap = 0; tap < DfeTaps; tap++) begin
        buffer_q[FfeTaps+tap] <= {row.dfe[tap].q[CoefW-1-:16], row.dfe[tap].i[CoefW-1-:16]};
      end
    end else if (take_symbol) begin
      buffer_q[7'(Taps)+7'(count_q)] <= {6'd0, beat.beat.soft_q, 6'd0, beat.beat.soft_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  logic [127:0][31:0] window;

  always_comb begin
    window = '0;
    for (int word = 0; word < Words; word++) window[word] = buffer_q[word];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ctl.rd_data <= '0;
    else ctl.rd_data <= window[ctl.rd_addr];
  end

  // The done pulse comes with the last take, so that the registers set DONE
  // at the edge that clears BUSY.
  assign ctl.busy  = state_q != SnapIdle;
  assign ctl.done  = take_last;
  assign ctl.count = count_q;

endmodule
