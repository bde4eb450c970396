// =============================================================================
// tqm_hold.sv : slot-rate hold chain
// =============================================================================

// Stage k loads 4 k cycles after the start strobe, so it holds the value of
// the slot in cycles Start + 4 k + 1 to Start + 4 k + 4, with Start the cycle
// of the strobe.
module tqm_hold #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  start,
    input  data_t d,
    output data_t stage[Depth]
);

  import tqm_pkg::SlotCycles;

  localparam int unsigned StrobeLen = SlotCycles * (Depth - 1) + 1;

  logic [StrobeLen-1:0] strobe;

  // Load strobes
  assign strobe[0] = start;

  if (StrobeLen > 1) begin : g_strobe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        strobe[StrobeLen-1:1] <= '0;
      end else begin
        strobe[StrobeLen-1:1] <= strobe[StrobeLen-2:0];
      end
    end
  end

  // Stages
  always_ff @(posedge clk) begin
    if (strobe[0]) begin
      stage[0] <= d;
    end
  end

  for (genvar k = 1; k < Depth; k++) begin : g_stage
    always_ff @(posedge clk) begin
      if (strobe[SlotCycles*k]) begin
        stage[k] <= stage[k-1];
      end
    end
  end

endmodule
