// =============================================================================
// tb.f : carrier recovery testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_dot_cs.sv
rtl/common/tqm_add_split.sv

// Package and interfaces
rtl/pkg/tqm_pkg.sv
rtl/if/tqm_coarse_if.sv
rtl/if/tqm_cplx_if.sv
rtl/if/tqm_eqout_if.sv
rtl/if/tqm_err_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_met_if.sv
rtl/if/tqm_mode_if.sv
rtl/if/tqm_mixwin_if.sv
rtl/if/tqm_need_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_slc_if.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_win_if.sv

// Carrier unit
rtl/car/tqm_rcv_pkg.sv
rtl/car/tqm_car_pkg.sv
rtl/car/tqm_sincos_rom_pkg.sv
rtl/car/tqm_sincos.sv
rtl/car/tqm_car_mix.sv
rtl/car/tqm_car_rot.sv
rtl/car/tqm_car_derot.sv
rtl/car/tqm_car_pd.sv
rtl/car/tqm_car_loop.sv
rtl/car/tqm_car_fd_norm.sv
rtl/car/tqm_car_fd.sv
rtl/car/tqm_car_sweep.sv
rtl/car/tqm_car_jump.sv
rtl/car/tqm_car.sv

// Checkers
dv/checkers/tqm_car_chk.sv
dv/checkers/tqm_car_mix_chk.sv
dv/checkers/tqm_rcv_chk.sv

// Testbench
dv/tb/rcv/tqm_rcv_ref_pkg.sv
dv/tb/car/tqm_car_tb.sv
