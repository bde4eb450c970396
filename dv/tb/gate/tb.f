// =============================================================================
// tb.f : reset testbench on the RTL
// =============================================================================

-f rtl/tqm.f
-f rtl/common/macros/macros.f
dv/tb/gate/tqm_xreset_tb.sv
