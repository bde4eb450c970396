// =============================================================================
// tqm_ram_tile.sv : memory macros placed side by side
// =============================================================================

// A single-port tile shares one address between read and write. The write
// wins and the read of that cycle is lost.
module tqm_ram_tile #(
    parameter  bit          SinglePort = 1'b0,
    parameter  int unsigned Depth      = 128,
    parameter  int unsigned Width      = 64,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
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
  localparam int unsigned MacroW = SinglePort ? 256 : 64;
  localparam int unsigned MacroDepth = !SinglePort ? 128 : (Depth <= 64) ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroW - 1) / MacroW;
  localparam int unsigned WideW = Columns * MacroW;

  if (Depth > MacroDepth) begin : g_too_deep
    $error("tqm_ram_tile: no macro shape for %0d rows", Depth);
  end

  // ---------------------------------------------------------------------------
  // Rows and words
  // ---------------------------------------------------------------------------
  logic [MacroAddrW-1:0] rd_row;
  logic [MacroAddrW-1:0] wr_row;
  logic [     WideW-1:0] wr_wide;
  // verilator lint_off UNUSEDSIGNAL
  logic [     WideW-1:0] rd_wide;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    rd_row = '0;
    wr_row = '0;
    rd_row[AddrW-1:0] = rd_addr;
    wr_row[AddrW-1:0] = wr_addr;
  end

  assign wr_wide = WideW'(wr_data);
  assign rd_data = rd_wide[Width-1:0];

  // ---------------------------------------------------------------------------
  // Macro columns
  // ---------------------------------------------------------------------------
  if (SinglePort) begin : g_sp

    logic [MacroAddrW-1:0] row;

    assign row = wr_en ? wr_row : rd_row;

    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MacroDepth == 64) begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (rd_en | wr_en),
            .we_in  (wr_en),
            .addr_in(row),
            .wd_in  (wr_wide[c*MacroW+:MacroW]),
            .rd_out (rd_wide[c*MacroW+:MacroW])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (rd_en | wr_en),
            .we_in  (wr_en),
            .addr_in(row),
            .wd_in  (wr_wide[c*MacroW+:MacroW]),
            .rd_out (rd_wide[c*MacroW+:MacroW])
        );
      end
    end

  end else begin : g_1r1w

    logic [WideW-1:0] wr_mask;

    assign wr_mask = WideW'({Width{1'b1}});

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_row),
          .rdata_out(rd_wide[c*MacroW+:MacroW]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_row),
          .wdata_in (wr_wide[c*MacroW+:MacroW]),
          .wmask_in (wr_mask[c*MacroW+:MacroW])
      );
    end

  end

endmodule
