// =============================================================================
// tqm_win_if.sv : interpolation window read from the sample buffer
// =============================================================================

interface tqm_win_if;
  import tqm_pkg::*;

  // request, offset of the first sample from the channel's read base
  logic               req_valid;
  logic [WinOffW-1:0] req_off;

  // raw samples one cycle later, oldest first
  logic               rsp_valid;
  logic [WinOffW-1:0] rsp_off;
  smp_t [        3:0] rsp_smp;

  modport req(output req_valid, output req_off);
  modport buffer(input req_valid, input req_off, output rsp_valid, output rsp_off, output rsp_smp);
  modport mix(input rsp_valid, input rsp_off, input rsp_smp);
endinterface
