// =============================================================================
// tb.f : slicer testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_add_split.sv

rtl/pkg/tqm_pkg.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_met_if.sv
rtl/if/tqm_cplx_if.sv
rtl/if/tqm_slc_if.sv
rtl/slc/tqm_slc_pkg.sv
rtl/slc/tqm_mer_log_rom_pkg.sv
rtl/slc/tqm_slc_cross.sv
rtl/slc/tqm_slc.sv
dv/checkers/tqm_slc_chk.sv
dv/tb/slc/tqm_slc_tb.sv
