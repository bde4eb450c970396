// =============================================================================
// tqm_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// A read and a write in the same cycle are allowed only while the array is
// built from flops. On a macro the write wins and the read is lost.
module tqm_ram_sp #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned Width = 8,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Shape
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= MaxFlopBits;

  if (UseFlops) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    // Below the macro size both wrappers build the same flops, so the array
    // is taken from the 1R1W wrapper.
    tqm_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_flops (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    tqm_ram_tile #(
        .SinglePort(1'b1),
        .Depth     (Depth),
        .Width     (Width)
    ) u_tile (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

  end

endmodule
