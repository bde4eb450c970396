=====================================
Tanzanite-QAM Design Review Findings
=====================================

.. sectnum::

The architecture was reviewed before design work by reviewers who had only the
customer requirements and the plan, and a second reading of the plan later
added five cases. The built design was read three more times, once for its
changes to the plan, once as landed and once against the acquisition,
tracking and closure requirements. Each row gives the failing case, its
severity, the fix in the design (or the reason for none) and the test or run
that covers it.

First Review
============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A warm restore after a lock whose MER never reached the save level reads
       a saved coefficient row that was never written.
     - serious
     - A context-init slot writes the cold-start taps to both rows. A
       per-channel saved-valid flag gates every restore.
     - ctx unit testbench (both rows written on init, saved-valid cleared on
       restart), sup unit testbench (loss without a save goes to COLD),
       top-level test cold_early_ci.
   * - 2
     - A restart fires in the cycle in which the channel is reissued, and the
       first slot after a rate change uses the old sample need.
     - serious
     - A pending restart masks issue and runs only when the channel is neither
       in flight nor issuing. The need is loaded from the new configuration.
     - ctx unit testbench (restart at random offsets from issue, sample
       conservation assertion), top-level tests meet and reconfig (restart of
       a running channel with a new rate and constellation).
   * - 3
     - An impulse freeze sustains itself forever on a channel hotter than its
       power reference.
     - serious
     - A maximum freeze length with reseeding of the power references and
       detection armed after the AGC settles. The sequencer count and the
       sweep dwell count pause on a frozen symbol, so the longest freeze
       bounds every pause.
     - agc and sup unit testbenches (longest freeze, reseed), top-level test
       level_step_ci (+10 dB step at cold start and while locked).
   * - 4
     - At Fs/Rs near 20 the next window starts beyond the newest sample, and an
       unsigned balance wraps.
     - serious
     - The read base advances by the integer part of the on-time position only,
       so the balance cannot go negative. It is kept signed, and an assertion
       holds it within 0 to 32.
     - ctx assertion on the balance in every top-level test, smoke16 (channels
       at Fs/Rs of 20 and of 2.5).
   * - 5
     - A 90-degree phase jump is invisible to a detector on the smoothed phase
       error.
     - serious
     - A matched antisymmetric correlator on the raw phase error.
     - Built. rcv and car unit testbenches, top-level tests phase_jump_ci,
       phase_jump_p90, phase_jump_m90 and phase_jump_fa. The correlator
       misses most jumps, which the README lists as a known issue.
   * - 6
     - Resampling a wideband input folds noise into the band.
     - serious
     - The input contract requires each channel band-limited to its own band,
       and the testbench's channelizer model enforces it.
     - Stimulus generator channelizer model, SER against theory at Fs/Rs of
       2.86 (ser16_ci to ser256_ci). The SER cases at Fs/Rs of 20 are in
       the long set, which was not run to completion.
   * - 7
     - Residual FM at 1 MBd slides the signal through the matched filter.
     - serious
     - Frequency offload from the fine loop into the coarse mixer.
     - Top-level tests fm_ci, fm100k_7mbd and fm100k_1mbd. The 1 MBd channel
       does not lock under FM, which the README lists as a known issue.
   * - 8
     - The fine loop bandwidth for residual FM was ambiguous.
     - serious
     - Loop gains are given as natural frequency per symbol, with presets.
     - Presets in the carrier chapter. The FM tests of row 7.
   * - 9
     - A warm restore has no path for the saved frequency.
     - serious
     - The carrier unit keeps the saved coarse and fine frequency and restores
       them on the descriptor's restore flag.
     - car unit testbench (save and restore), top-level tests dropout_ci and
       warm12 (warm reacquisition at +12% offset).
   * - 10
     - The impulse freeze starts one symbol late and lets a large detector
       output into the loops.
     - serious
     - Impulse detection on the interpolator output ahead of the matched
       filter, gating every update of the same slot.
     - Top-level tests impulse_ci and impulse (burst 20 dB above the signal
       during LMS tracking).
   * - 11
     - A cold reacquisition restarts the sweep from zero, so lock time has no
       bound.
     - serious
     - The sweep position survives a cold reacquisition, a failed position is
       skipped for one pass, and a dwell that expires goes through COLD.
     - rcv unit testbench (sweep entry through init and COLD), top-level tests
       pullin_ci, pullin5, pullin18 and false_lock.
   * - 12
     - Tap energy does not fit the idle lane cycles of one slot.
     - minor
     - FFE energy on even symbols and DFE energy on odd symbols.
     - eq unit testbench.

Second Review
=============

The second reading found the cases below. Cases 3 and 5 are fixed in the
design as built. Cases 1, 2 and 4 concern the recovery machinery, and their
rules are in the Datapath Specification and the test plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - At 16-QAM a carrier offset of +18% reads as -7% plus a quarter turn per
       symbol, so the constellation stands still and the channel reports
       LOCKED with wrong data.
     - serious
     - Before LOCKED the half-symbol correlation of the band edges ahead of
       the matched filter, turned back by pi times the fine loop frequency,
       must lie within 22.5 degrees of its place at a true lock, so a lock
       whose spectrum lies about Rs/4 from the loop frequency is rejected.
     - Top-level tests band_edge_ci (16-QAM at ±14% and ±15% with the sweep
       at 0 and the offload off) and band_pass_ci (true locks of the same
       case).
   * - 2
     - An equalizer that diverges in TRACK or ACQUIRE is never reset, so the
       channel sweeps forever.
     - serious
     - The DFE is neither applied nor adapted in ACQUIRE. Divergence leads to
       COLD from every active state, and a TRACK timeout goes through COLD.
     - sup unit testbench (divergence from every active state), top-level
       tests diverge_ci (all step shifts 0, divergence from ACQUIRE),
       diverge_track_ci, diverge_lock_ci, diverge_warm_ci and
       timeout_cold_ci.
   * - 3
     - Coarse mixer words applied at write-back make a channel's output depend
       on the other channels' load.
     - serious
     - The coarse mixer sits on the read side of the sample buffer and takes
       each sample's phase from its index relative to the symbol's read base,
       so a new frequency acts from a fixed sample of the symbol stream.
     - Bit-exact scoreboard of every channel against the single-channel model
       in the top-level tests.
   * - 4
     - During a freeze at the steepest slope of 100 kHz residual FM the held
       DCO drifts by 13 degrees and 256-QAM loses lock.
     - serious
     - The carrier loop is of third order in LOCKED and WARM, and a frozen
       slot advances the integrator by its slope or by an average of it.
     - car unit testbench (frozen slots on a frequency ramp), top-level test
       fm_impulse7_ci (a 40 us burst at the steepest slope at 7 MBd).
   * - 5
     - Several configuration writes reach the signal path before the restart
       that should apply them.
     - serious
     - Configuration writes go to a shadow copy, which the restart copies to
       the active copy in the cycle in which it runs.
     - Top-level tests reconfig and meet (a shadow write while the channel
       runs takes effect only at its next restart).

Review of the Design Changes
============================

The design changed the plan in four places: the coarse mixer moved to the
read side of the sample buffer, configuration writes go to a shadow copy that
a restart makes active, the slot timeline was fixed, and the read base
advances by the integer part of the on-time position only. These changes were
reviewed in the same way, against the documents. The review confirmed the
slot timeline, the RAM phases, the read-side mixer and the buffer fill bound
(at most 31 samples at Fs/Rs of 20 with the worst scheduling delay). Its
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A cold reacquisition issues a context-init slot on the need that the
       discarded context reported. At Fs/Rs of 20 the init slot reads a sample
       that may not have arrived, so the output depends on other channels'
       load, and a small step lets the balance go negative.
     - serious
     - The scheduler tests the balance against the larger of the stored need
       and the need of a slot that starts from position 0.
     - ctx unit testbench (cycle model of the rule), balance assertion.
   * - 2
     - With the CableLabs 2 echo the FFE cannot reach the hand-over error
       level in ACQUIRE, because the DFE is off there.
     - serious
     - A late acquisition phase adapts the FFE and DFE by LMS after the
       frequency detector locks. The sequencer runs TRACK with LMS, and the
       DFE joins 2,000 symbols after the hand-over.
     - Top-level tests echo_sweep_ci and echo_sweep. The echo channels do not
       lock, which the README lists as a known issue.
   * - 3
     - A 10 us dropout at 1 MBd lasts 10 symbols, too short for the
       signal-loss flag and the short error average.
     - serious
     - Loss is flagged on a run of four low-power symbols and confirmed by the
       error power.
     - Top-level tests dropout_ci and dropout (1 MBd and 7 MBd).
   * - 4
     - FIRST came back every 65,536 symbols, because it was taken from a
       wrapping symbol count.
     - serious
     - A first-pending flag per channel, set by a restart and cleared at issue.
     - ctx unit testbench (descriptor check).
   * - 5
     - A configuration write in the restart cycle had no stated outcome.
     - minor
     - The active copy takes the shadow value from before the write, as the
       interface specification states.
     - Top-level test meet (shadow writes around the restart cycle).
   * - 6
     - A channel enabled again could run one slot on its old context before
       its restart.
     - minor
     - The restart request masks issue in the cycle it arrives, and the
       register block raises it in the same cycle as the enable bit.
     - ctx unit testbench (cycle model of the rule), top-level tests disable
       and meet.
   * - 7
     - Sixteen channels at 8 MBd exceed the slot rate, and a zero timing step
       wraps the window offset.
     - minor
     - The symbol rate limit is stated, and timing steps outside 1.25 to 10
       samples are refused with ``pslverr``.
     - Top-level test regs (both TIM_STEP limits refused).
   * - 8
     - A phase jump found by the correlator comes too late for the beat of
       its own slot.
     - minor
     - The jump is reported on the channel's next beat.
     - Bit-exact scoreboard of the PHASE_JUMP flag in every top-level test.
   * - 9
     - An impulse that peaks on a mid instant is caught only above 19.6 dB.
     - minor
     - Detection on the larger of the mid and on-time powers, next to the
       short average of the on-time power.
     - Top-level tests burst_hold_ci (bursts of 20, 12 and 10 dB, each
       counted, frozen slots hold the model's state) and impulse_ci, and the
       lead of the freeze against twin runs in make model-burst.

Review of the Built Design
==========================

The landed design was read again, and its CI was run on a clean clone. The
findings are listed below, heaviest first.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - On plain AWGN at zero offset some channels never left acquisition
       (1 of 16 at 32-QAM, 2 at 64-QAM, 9 at 128-QAM, 1 at 256-QAM), and the
       measure tests passed because SER was judged over locked channels
       only. The hand-over level lay above the short error power of an
       output with no phase structure (4096 x 2/3), so every settled CMA
       output handed over, and TRACK then sat in a false decision-directed
       equilibrium for longer than the run.
     - serious
     - The hand-over needs a 1,024-symbol window within 3 dB of the lock MER
       after at least 2,048 symbols (and detector lock at 16, 64 and
       256-QAM), a failed window in TRACK or WARM leaves the state, and the
       carrier loop is narrower in ACQUIRE at 128-QAM. Every measure test
       fails a channel that does not reach LOCKED within the lock-time bound
       of its constellation.
     - ser16_ci to ser256_ci and mer256_ci (lock time of every channel
       against the bound of the sequencer chapter).
   * - 2
     - The 480 MHz clock was missed by 255.7 ps in synthesis.
     - serious
     - The lane operands and operation code are registered after the one-hot
       merge, the carrier-loop integrator and DCO phase adds are split with a
       registered carry, and the detector, sweep and gain-control products
       are kept in carry-save form into the next stage. A third pass gave
       the band-edge squares and the detector normalization their own
       stages, rounded the gain step a stage earlier, registered the loop
       rounding constants and the derotator's table read, and keeps the
       sequencer's band-edge product in carry-save form for a stage. Five
       endpoints still miss by up to 22.5 ps, which the README lists.
     - make synth (README figures).
   * - 3
     - Booth recoding, carry-save compression and split adds were written
       again in eleven units.
     - minor
     - One recoder, one carry-save multiplier, one compressor tree and one
       split adder in the common folder, instantiated where a product or add
       spans stages. The two RAM wrappers share their flop array and place
       their macros through one tile module.
     - Every unit testbench and the top-level tests, bit-exact against the
       unchanged model.
   * - 4
     - The 1 MBd channel of mer256 reached 30.50 dB against 31.22 dB of the
       floating-point receiver.
     - serious
     - The gain-control step was the cause: at shift 9 the symbol power spread
       of 256-QAM enters the gain. The gain-control shift is 10 at every
       rate, the timing tracking loop is narrower, and the equalizer halves
       its steps near lock (the fine mode).
     - mer256 of make test-top-long, run on the design: 30.84 dB at 1 MBd
       and 30.85 dB at 7 MBd from the soft outputs over 40,000 symbols.
   * - 5
     - The long MER and SER runs never finished on the design.
     - minor
     - Top-level tests run four at a time after their simulators are built.
       A multithreaded build is available for long runs on an idle host.
     - make test-top-long was run on the design, and the README gives each
       figure with the revision it was measured on. make model-long runs
       the long recovery cases on the bit-exact model.
   * - 6
     - The slicer testbench did not parse in Verible, RESTART_PENDING was
       not checked at the cycle after the request, and the timing and
       equalizer units carry their delay lines through about 13,000 flops.
     - minor
     - Every SystemVerilog file parses and is in Verible's layout, with
       hand-aligned tables fenced by format comments, and make lint checks
       both. The register test reads RESTART_PENDING around the request. The
       two delay lines have segments of their own, the TIM line read at 17
       and written at 19 and the EQ line read at 22 and written at 31, so
       they are no longer carried to the write of the loop state.
     - make lint, top-level test regs, make synth-area (cell counts before
       and after in the README).
   * - 7
     - The band-edge check, divergence from every active state and the DCO
       slope during a freeze were specified but not built.
     - serious
     - Built with the recovery machinery (second review, rows 1, 2 and 4).
       The band-edge check compares the angle of the band-edge correlation
       with the fine frequency, and a frozen slot coasts the DCO on a
       smoothed slope and the timing NCO on its integrator.
     - band_edge_ci, band_pass_ci, diverge_ci, diverge_track_ci,
       diverge_lock_ci, diverge_warm_ci, timeout_cold_ci, fm_impulse7_ci,
       car unit testbench. fm_impulse1_ci stays in group known, because a
       1 MBd channel under this FM never locks.

Review of the Acquisition, Tracking and Closure Work
====================================================

The landed design was read against the requirements on acquisition, tracking
and closure, and its long cases were run. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - The CableLabs 1, 2 and 3, -13 dB reflection and five-ray microreflection
       models had no test, so nothing showed that the DFE cancels the CableLabs
       2 echo.
     - serious
     - Tests at 64 and 256-QAM at 7 and 1 MBd, short in CI and full length in
       the long set, with the MER beside the floating-point receiver. 256-QAM
       at 7 MBd locks on no model, because CMA runs without the DFE in ACQUIRE
       and the main tap at 12 leaves 1.5 symbols of FFE behind it. Not fixed
       yet.
     - mer_cl1_ci to mer_micro_ci (group known), mer_cl1 to mer_micro,
       echo_sweep_ci, echo_sweep.
   * - 2
     - 32 and 128-QAM pull-in was never measured.
     - serious
     - Pull-in cases of every constellation at +-2.5%, +-5% and +-18% and a
       sweep-off case of the cross constellations. 32-QAM locks only at +-5%
       and 128-QAM at no offset away from zero. A gap detector was studied in
       the floating-point receiver and not built, because 128-QAM still never
       reached its hand-over there.
     - pullin5_all_7n, _7p, _1n, _1p, pullin18_all_7, pullin18_all_1 (long),
       pullin_cross (make model-long).
   * - 3
     - At 32-QAM the sweep dwell expires on the same symbol as the hand-over to
       TRACK. The model took the expiry first, against the sequencer chapter,
       and differed from the design.
     - serious
     - The model checks the hand-over first. The design was right.
     - pullin5_all_* equal on every beat, sup unit testbench.
   * - 4
     - The dropout checks read LOCKED on the beat just before the dropout's
       beat, but the loss is declared one or two beats earlier, because the
       gain control sees the blanked samples ahead of the symbol at the main
       tap. cold_early_ci also read a relock bound of 0 as any time and failed
       on that check alone.
     - minor
     - The harness reads LOCKED 16 beats before the dropout. cold_early_ci has
       the bound of a relock through COLD (16,385 beats from the loss).
     - dropout_ci and cold_early_ci, both now in group ci.
   * - 5
     - The clock was missed by 22.5 ps on the frequency detector's v products
       and the CMA deviation products, and the same paths moved by up to 180 ps
       between runs.
     - serious
     - Each path got a stage boundary of its own with no change of latency: CMA
       R2 registered with the squares, the detector's difference products as
       single carry-save trees, the phase detector term as one tree, split
       adders in the cross slicer, a prefix adder for the gain-control step.
     - make synth (+64.4 ps, no failing endpoint), make pnr (+42.2 ps at WC),
       unit testbenches and every CI test equal on every beat.
   * - 6
     - No layout, corner or router DRC evidence existed.
     - serious
     - make pnr takes the whole design through the stock ASAP7 flow from one
       config and the top SDC, and a script fails on any missing or failing
       figure. At 45% utilisation the router left 281 M4 spacing faults beside
       one RAM macro, so the core is sized for 40%.
     - make pnr.
   * - 7
     - The unbuffered reset would steer floorplan repair and timing-driven
       placement.
     - minor
     - Paths from rst_n are false during those two steps only, and the
       exception is removed before any SDC is written.
     - make pnr (the final SDC holds no exception).
   * - 8
     - Nothing showed that a netlist matches the RTL, that the netlist runs a
       top-level test, or that control outputs are known after a reset from X.
     - serious
     - make eq and make eq-units prove a netlist whole or unit by unit. make
       gate runs smoke16 on the netlist against the model. A four-state
       testbench checks every control output after a one-edge reset on the RTL
       (in CI) and on the netlist.
     - make eq-units, make gate, make xreset-rtl, make xreset-gate.
   * - 9
     - The proved context-store properties had no concurrent twin in
       simulation, a proof group that kept no assertion would have passed, and
       parallel proof tasks shared one status database.
     - minor
     - Every proved property has a twin in the ctx checker. Each proof group
       runs in its own folder and must keep exactly its own assertions.
     - make formal (2 and 3 channels), vl-ctx and sim-ctx with five planted
       faults.
   * - 10
     - The reports of the phase-jump detector in pullin18 and fm100k_7mbd were
       not classified.
     - moderate
     - Traced on the model to single noise peaks of 11 to 15 times the mean
       error energy with no turn of the decisions, so they are false alarms. A
       six-symbol window rule removes most of them in the floating-point
       receiver but was not built, because it misses 13 of 59 jumps at 256-QAM.
     - phase_jump_fa, jump_frac_ci (group known), phase_jump_frac,
       phase_jump_fa31.
   * - 11
     - The 10 dB burst of the long impulse case lay beyond the end of its 1 MBd
       channel.
     - minor
     - The channel runs 56,000 symbols.
     - impulse (long).
   * - 12
     - The 256-QAM channels of warm12 fall from WARM to COLD after the dropout
       at +12% and never relock.
     - serious
     - None yet.
     - warm12 (long).
   * - 13
     - The slot-rate hold chains of the gain control were written by hand, and
       the derotator carried two copies of one rotation.
     - minor
     - tqm_hold in rtl/common serves the timing unit, the gain control and its
       band-edge module, and tqm_car_rot is instantiated twice.
     - agc, tim and car unit testbenches, every CI test equal on every beat.

Review of the Revised Acquisition and Recovery Plan
===================================================

The acquisition and recovery part of the plan was revised after the first
measurements of the built design, and the revision was reviewed in the same
way, by a reviewer who had only the requirements and the revised plan. The
cases below are its findings, with the state of each fix in this revision.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 13
     - 256-QAM at 7 MBd with CableLabs 2 or the -13 dBc reflection. With the
       DFE behind the derotator, a coarse step of 4% of Rs turns the cancelling
       taps by 2 pi f d and leaves a residual echo of -12.9 to -15.8 dBc, so
       the eye closes and the right position is never handed over.
     - serious
     - Built: the FFE and the DFE both sit ahead of the derotator, the DFE is
       fed with the limited equalizer output in ACQUIRE and with the decision
       rotated back from the hand-over on, and its taps are limited in CMA.
       Not built: the sweep in windows with fine positions that preset the
       loop frequency, so every sweep position still starts the equalizer
       from a context init.
     - acq_echo_ci (ACQUIRE with the blind DFE on echo channels, scoreboarded
       on every beat), dfe_runaway_ci, mer_cl1_ci to mer_micro_ci and
       echo_sweep_ci (group known).
   * - 14
     - 256-QAM at 1 MBd under 100 kHz FM, LOCKED, then a 10 us dropout. The
       saved frequency can lie 3.8% of Rs from the carrier, and WARM times out
       to COLD.
     - serious
     - Not built: WARM restores the taps with the coarse frequency of the save
       and starts the fine loop from the coasted live frequency and rate.
     - None yet. fm_ci and fm_impulse1_ci (group known) show that a 1 MBd
       channel under this FM does not lock at all.
   * - 15
     - A burst during TRACK spoils the MER window and the running timer times
       the right position out. The same burst in WARM ends in COLD.
     - serious
     - Built: ERASURE symbols enter no MER window, and the sequencer count and
       the sweep dwell count pause on a frozen symbol, so the longest freeze
       bounds every pause.
     - burst_track_ci (locks at the same position), burst_long_ci,
       sup unit testbench (frozen stretch in ACQUIRE), burst_warm_ci (group
       known: the 7 MBd channels still fail the warm attempt).
   * - 16
     - The lane section put CMA on the FFE output while the acquisition
       section adapted both filters on the full output, so a model and an RTL
       written from different sections disagree on the first ACQUIRE update.
     - minor
     - Built: CMA adapts both filters on z', the sum of the FFE and the DFE
       ahead of the derotator, and the equalizer chapter states it once.
     - acq_echo_ci, eq unit testbench.
   * - 17
     - The snapshot of the hand-over taps shared the save flag, which also
       saved the frequencies and set saved-valid, and a restore reloaded the
       frequencies of the failed hand-over.
     - minor
     - Not built: it belongs to the sweep in windows of finding 13.
     - None yet.
   * - 18
     - A +10 dB step on a LOCKED 256-QAM channel trips the impulse flag, and
       at the longest freeze only the power references are reseeded, so LMS
       runs on a constellation 3.2 times too large.
     - serious
     - Not built. A gain reseeded from a free-running power average at the
       end of the freeze came within 0.2 dB on the model, but the channels
       still lost lock after 1,024 symbols of coasting.
     - level_step_ci, level_step_pm_ci (group known).
   * - 19
     - The revision as a whole: the equalizer ahead of the derotator changes
       the widths of the DFE line, the EQ and EQ line segments and the
       equalizer output, and the burst and jump rules widen the CAR segment.
     - moderate
     - The EQ line segment is 992 bits on four macros, the EQ segment 105
       bits, the CAR segment 751 bits on three macros. No port cycle moved,
       and the issue-to-last-write bound stays 54 against the spacing rule
       of 56.
     - make formal, full_rate16 through reconfig and backpressure, every CI
       test scoreboarded on every beat.

Review of the Band-Edge Correlation
===================================

The band-edge check was changed after echo channels at a true lock were sent
to COLD by it. Its specification was reviewed in the same way, by a reviewer
who had only the requirements and the revised chapters, and the first runs of
the floating-point receiver added one case. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 20
     - The power imbalance of the two band edges reads an echo tilt as carrier
       offset. 16-QAM at 1 MBd and 4 Msps, 24 dB, a 600 ns echo at -13 dB and
       +90 degrees, zero offset: the relative imbalance is 0.25 at the first
       lock decision, and the true lock goes to COLD. Under a half-symbol echo
       of -8 dB the channels never reach LOCKED. The quarter-turn alias shows
       the same imbalance, so no limit on it separates the two.
     - serious
     - The check takes the angle of the symbol-rate cyclic correlation of the
       band edges, which an echo scales but does not turn, against the fine
       frequency.
     - refl_lock1_ci, refl_lock_ci, short_echo_ci, band_edge_ci,
       band_pass_ci.
   * - 21
     - The first form correlated the interpolator pair at a lag of one symbol.
       The matched filter delays by 11.5 half-symbols, so with the timing
       locked the pair lies a quarter symbol either side of the pulse peak,
       where every product of even lag averages to zero. In the
       floating-point receiver the normalized mean of mag2(z_on) -
       mag2(z_mid) was -0.029 to +0.025 at the lock decisions, and the angle
       of the correlation was noise.
     - serious
     - The correlation is taken at a lag of half a symbol, whose products are
       centred on the pulse peaks. Its angle is pi times the offset, and the
       window is 22.5 degrees. The Recovery chapter and the timing chapter
       state the filter delay that the check rests on.
     - agc and sup unit testbenches, the band-edge tests above.
   * - 22
     - The first form averaged with asr after rounding c by 8 bits. The
       average then sat about 128 LSB below the mean in each component, a
       fixed vector that does not turn with the offset. On a bit-exact model
       of that form every quarter-turn alias from -13% to -18% passed at
       -33 dBFS, and on the model of the design true locks failed below about
       -22 dBFS (level_step_pm_ci channels 1 and 5 never locked).
     - serious
     - c is averaged at full scale into 32 bits with a rounded step, so the
       bias is below half an LSB and the mean stays resolved at the lowest
       input level that the gain control accepts.
     - band_low_ci (aliases and true locks at -33 and -40 dBFS), agc unit
       testbench (rounding at its half-way points).
   * - 23
     - The check has no condition on the size of the correlation. Where it
       vanishes (the timing a quarter symbol off, or roll-off 0.12 at an
       offset beyond the roll-off, where the matched filter passes no
       symbol-rate component) the test passes or fails by noise, about one
       time in four, for a true lock and an alias alike.
     - moderate
     - Not built. A floor on the size would turn a true lock whose
       correlation vanishes into a TRACK timeout, and no such lock was found
       among the cases run. Listed in the README's Known Issues.
     - None.
   * - 24
     - A single average over 256 symbols decides. 16-QAM at roll-off 0.15,
       16 dB Es/N0, 1 MBd at 20 Msps with the noise of the full input band:
       the angle has a standard deviation of 16.7 degrees, and a true lock is
       rejected in 1.2% of its attempts (2.3% at the worst rounding of k),
       each costing one more attempt.
     - minor
     - Not built. A longer average lags the offload of the fine frequency by
       more than the window allows. Listed in the README's Known Issues.
     - None.
