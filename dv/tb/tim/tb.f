// =============================================================================
// tb.f : timing recovery unit testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_add_split.sv

rtl/pkg/tqm_pkg.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_win_if.sv
rtl/if/tqm_mixwin_if.sv
rtl/if/tqm_pair_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_need_if.sv
rtl/if/tqm_met_if.sv
rtl/if/tqm_csr_if.sv
rtl/tim/tqm_tim_pkg.sv
rtl/tim/tqm_mf_rom_pkg.sv
rtl/common/tqm_hold.sv
rtl/tim/tqm_tim_farrow.sv
rtl/tim/tqm_tim_mf.sv
rtl/tim/tqm_tim_loop.sv
rtl/tim/tqm_tim.sv
dv/checkers/tqm_tim_chk.sv
dv/tb/tim/tqm_tim_tb.sv
