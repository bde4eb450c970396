// =============================================================================
// tqm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// A read of the row written in the same cycle returns the old contents.
module tqm_ram_1r1w #(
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
  localparam int unsigned MacroW = 64;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroAddrW = 7;
  localparam bit UseFlops = (Depth * Width) <= MaxFlopBits;
  localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;

  if (UseFlops) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [Width-1:0] mem       [Depth];
    logic [Width-1:0] rd_q;
    logic             wr_held_q;
    logic [AddrW-1:0] wr_addr_q;
    logic [Width-1:0] wr_data_q;

    // A write is held one cycle before it enters the array, so the cycle that
    // forms the write data does not also drive it to every row. A read of the
    // held row takes the held data.
    always_ff @(posedge clk) begin
      wr_held_q <= wr_en;
      if (wr_en) begin
        wr_addr_q <= wr_addr;
        wr_data_q <= wr_data;
      end
      if (wr_held_q) mem[wr_addr_q] <= wr_data_q;
      if (rd_en) rd_q <= (wr_held_q && wr_addr_q == rd_addr) ? wr_data_q : mem[rd_addr];
    end

    assign rd_data = rd_q;

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [  MacroAddrW-1:0] raddr;
    logic [  MacroAddrW-1:0] waddr;
    logic [Tiles*MacroW-1:0] wd_wide;
    logic [Tiles*MacroW-1:0] mask_wide;
    // verilator lint_off UNUSEDSIGNAL
    logic [Tiles*MacroW-1:0] rd_wide;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      raddr = '0;
      waddr = '0;
      raddr[AddrW-1:0] = rd_addr;
      waddr[AddrW-1:0] = wr_addr;
    end

    assign wd_wide   = (Tiles * MacroW)'(wr_data);
    assign mask_wide = (Tiles * MacroW)'({Width{1'b1}});
    assign rd_data   = rd_wide[Width-1:0];

    if (Depth > MacroDepth) begin : g_too_deep
      $error("tqm_ram_1r1w: no macro shape for %0d rows", Depth);
    end

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (raddr),
          .rdata_out(rd_wide[t*MacroW+:MacroW]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (waddr),
          .wdata_in (wd_wide[t*MacroW+:MacroW]),
          .wmask_in (mask_wide[t*MacroW+:MacroW])
      );
    end

  end

endmodule
