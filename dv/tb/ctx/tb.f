// =============================================================================
// tb.f : context unit testbench file list
// =============================================================================

// Package and interfaces
rtl/pkg/tqm_pkg.sv
rtl/if/tqm_csr_if.sv
rtl/if/tqm_mode_if.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_win_if.sv
rtl/if/tqm_need_if.sv
rtl/if/tqm_beat_if.sv
rtl/if/tqm_seg_if.sv

// Memories
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/tqm_ram_sp.sv
rtl/common/tqm_ram_1r1w.sv
rtl/common/tqm_ram_tile.sv

// Context unit
rtl/ctx/tqm_ctx_pkg.sv
rtl/ctx/tqm_ctx_rec.sv
rtl/ctx/tqm_ctx_sched.sv
rtl/ctx/tqm_ctx_in.sv
rtl/ctx/tqm_ctx_seg.sv
rtl/ctx/tqm_ctx_store.sv
rtl/ctx/tqm_ctx_outq.sv
rtl/ctx/tqm_ctx.sv

// Testbench and checker
dv/checkers/tqm_ctx_chk.sv
dv/tb/ctx/tqm_ctx_tb.sv
