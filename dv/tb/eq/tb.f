// =============================================================================
// tb.f : equalizer unit testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_add_split.sv

rtl/pkg/tqm_pkg.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_pair_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_slc_if.sv
rtl/if/tqm_err_if.sv
rtl/if/tqm_eqout_if.sv
rtl/if/tqm_met_if.sv
rtl/eq/tqm_eq_pkg.sv
rtl/eq/tqm_eq_lane.sv
rtl/eq/tqm_eq_lanes.sv
rtl/eq/tqm_eq_update.sv
rtl/eq/tqm_eq_filter.sv
rtl/eq/tqm_eq_energy.sv
rtl/eq/tqm_eq_cma.sv
rtl/eq/tqm_eq.sv
dv/checkers/tqm_eq_chk.sv
dv/tb/eq/tqm_eq_tb.sv
