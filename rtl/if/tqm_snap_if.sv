// =============================================================================
// tqm_snap_if.sv : snapshot control and read port
// =============================================================================

interface tqm_snap_if;
  import tqm_pkg::*;

  localparam int unsigned SnapAddrW = 7;

  // control from the registers
  logic                 start;     // pulse, capture the next slots of ch
  logic [ChW-1:0]       ch;

  // state to the registers
  logic                 busy;
  // verilog_format: off
  logic                 done;      // pulse, last symbol taken
  logic [5:0]           count;     // soft symbols captured
  // verilog_format: on

  // read port, data valid one cycle after the address
  logic [SnapAddrW-1:0] rd_addr;
  logic [31:0]          rd_data;

  modport regs(
      output start,
      output ch,
      output rd_addr,
      input busy,
      input done,
      input count,
      input rd_data
  );
  modport snap(
      input start,
      input ch,
      input rd_addr,
      output busy,
      output done,
      output count,
      output rd_data
  );
endinterface
