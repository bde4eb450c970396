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
  localparam bit UseFlops = (Depth * Width) <= MaxFlopBits;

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
    tqm_ram_tile #(
        .SinglePort(1'b0),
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
