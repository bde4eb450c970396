// =============================================================================
// tb.f : gain control testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_add_split.sv
rtl/common/tqm_add_prefix.sv

rtl/pkg/tqm_pkg.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_pair_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_met_if.sv
rtl/agc/tqm_agc_pkg.sv
rtl/common/tqm_hold.sv
rtl/agc/tqm_agc_edge.sv
rtl/agc/tqm_agc.sv
dv/checkers/tqm_agc_chk.sv
dv/tb/agc/tqm_agc_tb.sv
