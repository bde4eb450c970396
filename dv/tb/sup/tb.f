// =============================================================================
// tb.f : sequencer testbench file list
// =============================================================================

rtl/pkg/tqm_pkg.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_met_if.sv
rtl/if/tqm_slc_if.sv
rtl/if/tqm_mode_if.sv
rtl/if/tqm_csr_if.sv
rtl/if/tqm_beat_if.sv
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_add_split.sv
rtl/sup/tqm_sup_pkg.sv
rtl/sup/tqm_sup.sv
dv/checkers/tqm_sup_chk.sv
dv/tb/sup/tqm_sup_tb.sv
