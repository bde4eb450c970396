// =============================================================================
// tqm_seg_if.sv : one context segment between store and unit
// =============================================================================

// The unit never supplies a row. The store writes the row of the channel that
// its own issue record names for the segment's write cycle.
interface tqm_seg_if #(
    parameter int unsigned Width = 8
);
  // Strobe for the bound checkers, the consumer works on fixed cycles
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             wr_valid;
  logic [Width-1:0] wr_data;

  modport store(output rd_valid, output rd_data, input wr_valid, input wr_data);
  modport unit(input rd_valid, input rd_data, output wr_valid, output wr_data);
endinterface
