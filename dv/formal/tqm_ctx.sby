# =============================================================================
# tqm_ctx.sby : issue spacing and context isolation proofs
# =============================================================================

# Run from the repository root, with a work folder under build/.

# A task named by its channel count proves every property at once. A task
# with a group name as well keeps the assertions of that group only: issue
# (phase, spacing and channel), seg0 to seg8 (read strobe and row of one
# segment, in the order of tqm_ctx_formal) or saved (the saved-valid flag).
# Each group proves in a fraction of the time of the whole, and the groups run
# in parallel. A group fails when it does not keep exactly its own assertions,
# so that a renamed label cannot leave an empty proof that passes. A failing
# group ends in ERROR without a trace, because the witness conversion fails
# on the reduced model, so the trace comes from the task of all assertions.

[tasks]
ch2 pdr
ch3 pdr
ch4 pdr
ch2_bmc bmc
ch2_issue ch2 issue pdr
ch2_seg0 ch2 seg0 pdr
ch2_seg1 ch2 seg1 pdr
ch2_seg2 ch2 seg2 pdr
ch2_seg3 ch2 seg3 pdr
ch2_seg4 ch2 seg4 pdr
ch2_seg5 ch2 seg5 pdr
ch2_seg6 ch2 seg6 pdr
ch2_seg7 ch2 seg7 pdr
ch2_seg8 ch2 seg8 pdr
ch2_saved ch2 saved pdr
ch3_issue ch3 issue pdr
ch3_seg0 ch3 seg0 pdr
ch3_seg1 ch3 seg1 pdr
ch3_seg2 ch3 seg2 pdr
ch3_seg3 ch3 seg3 pdr
ch3_seg4 ch3 seg4 pdr
ch3_seg5 ch3 seg5 pdr
ch3_seg6 ch3 seg6 pdr
ch3_seg7 ch3 seg7 pdr
ch3_seg8 ch3 seg8 pdr
ch3_saved ch3 saved pdr

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 140

[engines]
pdr: abc pdr
bmc: smtbmc yices

[script]
ch2: read_slang -G Channels=2 -f files.f --top tqm_ctx_formal
ch3: read_slang -G Channels=3 -f files.f --top tqm_ctx_formal
ch4: read_slang -G Channels=4 -f files.f --top tqm_ctx_formal
ch2_bmc: read_slang -G Channels=2 -f files.f --top tqm_ctx_formal
prep -top tqm_ctx_formal
issue: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/a_issue_* tqm_ctx_formal/a_spacing %u %d
seg0: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?0?.* %d
seg1: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?1?.* %d
seg2: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?2?.* %d
seg3: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?3?.* %d
seg4: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?4?.* %d
seg5: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?5?.* %d
seg6: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?6?.* %d
seg7: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?7?.* %d
seg8: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/g_seg?8?.* %d
saved: chformal -assert -remove tqm_ctx_formal/t:$check tqm_ctx_formal/a_saved_valid %d
issue: select -assert-count 3 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
saved: select -assert-count 1 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg0: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg1: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg2: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg3: select -assert-count 3 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg4: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg5: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg6: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg7: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
seg8: select -assert-count 2 tqm_ctx_formal/t:$check r:FLAVOR=assert %i
async2sync
dffunmap

[files]
dv/formal/files.f
rtl/pkg/tqm_pkg.sv
rtl/if/tqm_csr_if.sv
rtl/if/tqm_mode_if.sv
rtl/if/tqm_slot_if.sv
rtl/if/tqm_win_if.sv
rtl/if/tqm_need_if.sv
rtl/if/tqm_beat_if.sv
rtl/if/tqm_seg_if.sv
rtl/common/tqm_ram_sp.sv
rtl/common/tqm_ram_1r1w.sv
rtl/ctx/tqm_ctx_pkg.sv
rtl/ctx/tqm_ctx_rec.sv
rtl/ctx/tqm_ctx_sched.sv
rtl/ctx/tqm_ctx_in.sv
rtl/ctx/tqm_ctx_seg.sv
rtl/ctx/tqm_ctx_store.sv
rtl/ctx/tqm_ctx_outq.sv
rtl/ctx/tqm_ctx.sv
dv/formal/tqm_ctx_formal.sv
