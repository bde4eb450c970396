// =============================================================================
// tb.f : recovery blocks testbench file list
// =============================================================================

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_dot_cs.sv
rtl/common/tqm_add_split.sv

// Packages
rtl/pkg/tqm_pkg.sv
rtl/car/tqm_rcv_pkg.sv

// Recovery blocks
rtl/car/tqm_car_fd_norm.sv
rtl/car/tqm_car_fd.sv
rtl/car/tqm_car_sweep.sv
rtl/car/tqm_car_jump.sv

// Checkers
dv/checkers/tqm_rcv_chk.sv

// Testbench
dv/tb/rcv/tqm_rcv_ref_pkg.sv
dv/tb/rcv/tqm_rcv_tb.sv
