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
  localparam int unsigned MacroW = 256;
  localparam bit UseFlops = (Depth * Width) <= MaxFlopBits;
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;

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
    logic [  MacroAddrW-1:0] addr;
    logic [Tiles*MacroW-1:0] wd_wide;
    // verilator lint_off UNUSEDSIGNAL
    logic [Tiles*MacroW-1:0] rd_wide;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      addr = '0;
      addr[AddrW-1:0] = wr_en ? wr_addr : rd_addr;
    end
    assign wd_wide = (Tiles * MacroW)'(wr_data);
    assign rd_data = rd_wide[Width-1:0];

    if (Depth > 256) begin : g_too_deep
      $error("tqm_ram_sp: no macro shape for %0d rows", Depth);
    end

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      if (MacroDepth == 64) begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (rd_en | wr_en),
            .we_in  (wr_en),
            .addr_in(addr),
            .wd_in  (wd_wide[t*MacroW+:MacroW]),
            .rd_out (rd_wide[t*MacroW+:MacroW])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (rd_en | wr_en),
            .we_in  (wr_en),
            .addr_in(addr),
            .wd_in  (wd_wide[t*MacroW+:MacroW]),
            .rd_out (rd_wide[t*MacroW+:MacroW])
        );
      end
    end

  end

endmodule
