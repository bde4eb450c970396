// =============================================================================
// tqm.f : default build file list
// =============================================================================

// Packages
rtl/pkg/tqm_pkg.sv
rtl/reg/tqm_reg_pkg.sv
rtl/ctx/tqm_ctx_pkg.sv
rtl/tim/tqm_tim_pkg.sv
rtl/tim/tqm_mf_rom_pkg.sv
rtl/agc/tqm_agc_pkg.sv
rtl/eq/tqm_eq_pkg.sv
rtl/car/tqm_rcv_pkg.sv
rtl/car/tqm_car_pkg.sv
rtl/car/tqm_sincos_rom_pkg.sv
rtl/slc/tqm_slc_pkg.sv
rtl/slc/tqm_mer_log_rom_pkg.sv
rtl/sup/tqm_sup_pkg.sv

// Interfaces
rtl/if/tqm_beat_if.sv
rtl/if/tqm_coarse_if.sv
rtl/if/tqm_cplx_if.sv
rtl/if/tqm_csr_if.sv
rtl/if/tqm_eqout_if.sv
rtl/if/tqm_err_if.sv
rtl/if/tqm_gate_if.sv
rtl/if/tqm_met_if.sv
rtl/if/tqm_mixwin_if.sv
rtl/if/tqm_mode_if.sv
rtl/if/tqm_need_if.sv
rtl/if/tqm_pair_if.sv
rtl/if/tqm_seg_if.sv
rtl/if/tqm_slc_if.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_snap_if.sv
rtl/if/tqm_win_if.sv

// Arithmetic
rtl/common/tqm_booth.sv
rtl/common/tqm_csa.sv
rtl/common/tqm_mul_cs.sv
rtl/common/tqm_dot_cs.sv
rtl/common/tqm_add_split.sv
rtl/common/tqm_add_prefix.sv
rtl/common/tqm_hold.sv

// Memories
rtl/common/tqm_ram_sp.sv
rtl/common/tqm_ram_1r1w.sv
rtl/common/tqm_ram_tile.sv

// Context store and scheduler
rtl/ctx/tqm_ctx.sv
rtl/ctx/tqm_ctx_in.sv
rtl/ctx/tqm_ctx_outq.sv
rtl/ctx/tqm_ctx_rec.sv
rtl/ctx/tqm_ctx_sched.sv
rtl/ctx/tqm_ctx_seg.sv
rtl/ctx/tqm_ctx_store.sv

// Timing recovery
rtl/tim/tqm_tim_farrow.sv
rtl/tim/tqm_tim_mf.sv
rtl/tim/tqm_tim_loop.sv
rtl/tim/tqm_tim.sv

// Gain control
rtl/agc/tqm_agc_edge.sv
rtl/agc/tqm_agc.sv

// Equalizer
rtl/eq/tqm_eq.sv
rtl/eq/tqm_eq_cma.sv
rtl/eq/tqm_eq_energy.sv
rtl/eq/tqm_eq_filter.sv
rtl/eq/tqm_eq_lane.sv
rtl/eq/tqm_eq_lanes.sv
rtl/eq/tqm_eq_update.sv

// Carrier recovery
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

// Slicer
rtl/slc/tqm_slc.sv
rtl/slc/tqm_slc_cross.sv

// Sequencer
rtl/sup/tqm_sup.sv

// Registers and top
rtl/reg/tqm_snap.sv
rtl/reg/tqm_reg.sv
rtl/top/tqm_top.sv
