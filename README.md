# Tanzanite-QAM

Tanzanite-QAM is a 16-channel single-carrier cable QAM demodulator written in
SystemVerilog. One time-shared engine at 480 MHz demodulates 16 complex
baseband channels handed over by a channelizer, at 1 to 7 MBd each, in 16-,
32-, 64-, 128- and 256-QAM. A scheduler issues one symbol of one channel every
four-cycle slot, and the slot carries the channel's context out of the context
RAMs, through a fixed-latency pipeline and back before the channel's next
symbol. The target process is ASAP7.

## Block Diagram

```
            +-------------------------------------------------------------+
 s_axis --->| input stage -> sample buffers (16 x 32 samples, 4 banks)    |
            |                      |                                      |
            |   scheduler (one channel per 4-cycle slot, round robin)     |
            |                      |                                      |
            |   coarse mixer -> Farrow interpolator -> matched filter     |
            |        ^                (timing NCO, Gardner, PI loop)      |
            |        |                         |                          |
            |        |          AGC (impulse and signal-loss flags)       |
            |        |                         |                          |
            |        |     FFE (16 taps T/2) + DFE (24 taps), 24 lanes    |
            |        |                         |                          |
            |        +---- carrier loop <- derotator <- slicer, MER       |
            |                                  |                          |
            |       sequencer -> output queues (16 x 8 beats) ----------->| m_axis
            |                                                             |
 APB4 ----->| registers, counters, snapshot, interrupt                    |---> irq
            +-------------------------------------------------------------+
  context segments: TIM, TIM line, AGC, EQ, EQ line, COEF (live and saved rows), CAR, SLC, SUP
```

## Features

The table lists what the RTL contains.

| Feature | State |
| --- | --- |
| AXI4-Stream input, 12-bit I/Q with a 4-bit channel tag, never stalled | built |
| 16 channel contexts, slot scheduler with the issue spacing rule, context isolation by construction | built |
| Coarse mixer on the read side of the sample buffer, cubic Farrow interpolator, 24-tap T/2 root-raised-cosine matched filter with four banks, Gardner detector, PI loop with acquisition and tracking gains, 32-bit NCO | built |
| Digital AGC after the matched filter, impulse detection on the larger power of the interpolant pair ahead of it, signal-loss detection, band-edge correlation average, reseed of the power references after the longest freeze | built; the gain itself is not reseeded after a level step (see Known Issues) |
| 16-tap T/2 FFE and 24-tap DFE on 24 shared complex MAC lanes, both ahead of the derotator. The DFE runs blind in ACQUIRE on the equalizer output limited to the constellation's largest radius, with a programmable tap limit, and on the decision rotated back from the hand-over on. CMA then LMS with a fine step near lock, saturating coefficients, live and saved rows, tap energy, main tap and DFE presets per constellation and symbol rate | built |
| Carrier loop with the fourth-power frequency detector, decision-directed phase tracking, third-order tracking in LOCKED and WARM, 24-bit DCO that coasts through a freeze on double averages of its frequency and of its slope settled before the burst, frequency offload into the coarse mixer, saved and restored frequency | built |
| Sweep of the coarse frequency over +-16% in 4% steps, with skip bits and dwell expiry through COLD | built |
| Phase-jump detector on a six-symbol window of slicer-error energy in LOCKED, with the direction from a pair of opposite turns and its valid bit in STATE bit 9 | built, misses part of the jumps at 64 and 256-QAM and gives few directions (see Known Issues) |
| Slicer for 16, 32 cross, 64, 128 cross and 256-QAM, 10-bit soft output, MER over 1,024 symbols in dB | built |
| Sequencer OFF, ACQUIRE, TRACK, LOCKED, WARM, COLD with the freeze overlay, divergence detection, band-edge check of the half-symbol band-edge correlation against the fine frequency | built |
| Output queues with drop counting and the DROP flag, LOCKED, ERASURE, PHASE_JUMP and FIRST flags | built |
| APB4 registers with shadow configuration, counters, snapshot of taps and soft symbols, one interrupt | built |
| Build options without the cross slicer and without the snapshot | built |

## Documents

- `doc/interface.rst`: ports, output beat, registers, reset and requests that meet.
- `doc/context.rst`: scheduler, sample buffer, context store and output queues.
- `doc/datapath.rst`: every width, rounding and loop equation, by unit.
- `doc/verification.rst`: stimulus, reference model, harness, tests, test plan and coverage.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/tqm_regs.h`: register map for software.
- `tools/README.rst`: which tool runs each step, with versions.

## Building and Testing

The test command is

```
make ci
```

It runs lint (Verilator `-Wall` and slang on the three builds, a parse and
layout check of every SystemVerilog file in Verible, and a parse of every
document), the unit and top-level tests with the reset-from-X test of the
RTL, the synthesis elaboration check, the proof of the context store at two
and three channels, line and branch coverage with the test plan's cover
points (merged from the coverage data of the test step), and the mutant
table. Each step prints its run time. `.ci/run` installs what these need and
calls it.

The targets below stay outside CI because of their run time.

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis of the full design at the slow corner (`make synth-area` keeps the units apart) |
| `make pnr` | synthesis with the units kept as modules, then place and route of the whole design under the stock ASAP7 flow, from `syn/pnr/config.mk` and `syn/tqm_top.sdc`, with a check of the routed figures and of the power grid |
| `make eq`, `make eq-units` | equivalence of a netlist with the RTL, whole or unit by unit |
| `make eq-routed` | equivalence of the routed netlist of `make pnr` with the RTL, unit by unit in place |
| `make gate`, `make xreset-gate` | `smoke16` on a netlist against the model, and the reset-from-X test on the netlist: the synthesized netlist of `make eq` by default, the routed one with `GATE_NETLIST=build/pnr/tqm_top/routed.v` |
| `make test-top-long` | the long MER, SER, echo, pull-in and recovery cases on the design |
| `make model-long` | the long recovery and pull-in cases on the bit-exact model alone |
| `make model-jump`, `make jump-study` | the phase-jump cases on the bit-exact model, and the phase-jump rule on traces of the floating-point receiver |

The tools behind each step are listed in `tools/README.rst`.

### Layout and Sign-Off

The whole design is laid out in one run, with the nine units of
`make synth-area` kept as modules from synthesis to the routed netlist. The
router adds no port to a unit and keeps every buffer, clock-tree cell and
hold buffer on one side of a unit port. Each unit gets a clock root buffer
ahead of the tree (`syn/pnr/clock_roots.tcl`). A unit output that the
receiving unit does not read keeps its driver
(`syn/pnr/keep_unit_outputs.tcl`), and a unit input that nothing inside its
unit reads is moved onto its driver's net before the netlist is written
(`syn/pnr/unit_inputs.tcl`), because the router leaves both without a driver
in the netlist that it writes with the units kept. The layout check counts
every top-level net of that netlist without exactly one driver as a fault.
`make eq-routed` cuts the routed netlist into the same pieces as
`make eq-units`: each unit in place under the routed top level, with the
other eight units as black boxes, and the top level over all nine boxes.
Each piece is proved against the RTL with the same boxes, with the stages of
the synthesis that made its reference as hints.

This way was chosen over a layout of each unit on its own for two reasons.
A unit synthesized as its own top takes the default widths of its interface
ports (8-bit context segments), so it is not the unit of the design. The
whole layout runs under the SDC of the top level, so every port keeps its
minimum and maximum delay and no budgets between units are needed. The
flat netlist is not proved, because the checker gave no answer on it in
three runs (see Known Issues).

The layout's check fails on any power-grid fault. Every supply shape and
every supply pin of the cells and of the 18 RAM macros must connect to the
grid, every RAM macro must have vias from the M5 straps to its VDD and VSS
pins, and the grid step must have placed every via that it planned.

## Measured Results

The table gives each figure with the requirement it answers and the make
target that measured it. The floating-point receiver is
`dv/stim/tqm_float_rx.py` on the same case, with the structure and the
presets of the design. Unless a row says otherwise, a figure was measured on
the design of this revision. This revision moved the FFE and the DFE ahead
of the derotator, so rows marked 6173629 (the previous revision) or 0e8ee3e
come from an older structure and were not rerun.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MER, 256-QAM, 31.4 dB Es/N0, 7 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.15 dB) | 30.86 dB (MER register), 30.77 dB (soft outputs) over 4,999 locked symbols | `make test` (`mer256_ci`) |
| MER, 256-QAM, 31.4 dB, 1 MBd at 20 Msps (0e8ee3e) | within 0.5 dB of the floating-point receiver (31.22 dB) | 30.91 dB (register), 30.84 dB (soft) over 40,007 locked symbols | `make test-top-long` (`mer256`) |
| SER on AWGN, Fs/Rs 2.86, 16 channels each | agrees with theory | SER and implementation loss: 16-QAM 1.45e-3 (0.24 dB), 32-QAM 1.58e-3 (0.34 dB), 64-QAM 1.31e-3 (0.22 dB), 128-QAM 1.63e-3 (0.35 dB), 256-QAM at 30.1 dB 2.04e-3 (0.52 dB), each inside the 99% band of theory with the 1 dB allowance of the check | `make test` (`ser16_ci` to `ser256_ci`) |
| SER on AWGN, Fs/Rs 2.86 and 20, 160,000 symbols per mode (0e8ee3e) | agrees with theory | at 2.86: 1.43e-3 (0.23 dB), 1.40e-3 (0.25 dB), 1.28e-3 (0.21 dB), 1.46e-3 (0.27 dB), 1.81e-3 (0.44 dB) for 16 to 256-QAM; at 20: 1.45e-3 (0.24 dB), 1.46e-3 (0.28 dB), 1.32e-3 (0.23 dB), 1.62e-3 (0.35 dB), 1.82e-3 (0.44 dB) | `make test-top-long` (`ser16_2p86` to `ser256_20`) |
| Lock from a cold start on AWGN at zero offset | every channel within the sequencer chapter's bound of a lock in the first attempt (8,192, 8,192, 12,288, 12,288 and 16,384 symbols for 16 to 256-QAM), which holds when the blind equalizer reaches the hand-over MER within the chapter's terms, plus the failed attempt for each fall-back to ACQUIRE. A slower blind equalizer lengthens the first attempt with no fixed bound (the chapter gives a 64-QAM channel of the bit-exact model that locked after 14,337 symbols) | 80 of 80 channels, at most 3,073, 4,097, 5,121, 9,217 and 12,289 symbols | `make test` (`ser16_ci` to `ser256_ci`) |
| LMS lock, 64 and 256-QAM at -4% to +5% of Rs, 7 MBd, sweep on | within 100,000 symbols | 16 of 16 channels, at 3,073 to 37,148 symbols | `make test` (`pullin_ci`) |
| LMS lock, carrier at +-2.5% and +-5% of Rs, all five constellations, 1 and 7 MBd (6173629) | within 100,000 symbols | 26 of 40 channels: 16-QAM 8 of 8, 32-QAM 4 of 8, 64-QAM 8 of 8, 128-QAM 0 of 8, 256-QAM 6 of 8 | `make test-top-long`, `make model-long` (`pullin5_all_*`) |
| LMS lock, carrier at +-18% of Rs, all five constellations, 1 and 7 MBd (6173629) | within 400,000 symbols | 11 of 20 channels: 16-QAM 4 of 4, 64-QAM 4 of 4, 256-QAM 3 of 4, 32 and 128-QAM 0 of 4 | `make model-long`, `make test-top-long` (`pullin18_all_7`, `pullin18_all_1`) |
| MER cost of 100 kHz peak-to-peak 120 Hz FM, 256-QAM, 31.4 dB (6173629) | at most 1 dB | 7 MBd: 0.31 dB from the MER register, none from the soft outputs. 1 MBd: the channel with FM does not lock. Model | `make model-long` (`fm100k_7mbd`, `fm100k_1mbd`) |
| Lock and MER on the five echo models of "Performance of a 256-QAM Demodulator/Equalizer in a Cable Environment" (Section 3.8.5), 64 and 256-QAM at 7 and 1 MBd, 31.4 dB | every channel within its lock bound, MER within 0.5 dB of the floating-point receiver | 15 of 20 channels lock, at 3,073 to 10,241 symbols, with soft MER 0.18 to 0.36 dB below the receiver. 256-QAM at 7 MBd locks on no model within the run, and the receiver converges on none but CableLabs 1 there. The MER register of 64-QAM at 1 MBd with CableLabs 3 reads 0.59 dB below the receiver | `make test` (`mer_cl1_ci` to `mer_micro_ci`, group known) |
| ACQUIRE with the blind DFE on echo channels, and a runaway DFE recursion | every beat equal to the model; a runaway recursion is caught as a divergence | every beat of `acq_echo_ci` equal to the model; in `dfe_runaway_ci` both channels count a divergence and COLD, and lock again once the presets are restored | `make test` (`acq_echo_ci`, `dfe_runaway_ci`) |
| CableLabs 2 echo with the sweep, +-5% at 7 MBd | within 100,000 symbols | 256-QAM channels at +5% and -5% not locked within the run | `make test` (`echo_sweep_ci`, group known) |
| Impulse bursts of 1 to 40 us at 20 dB while LOCKED | ridden through, erasures flagged | `impulse_ci` and `fm_impulse7_ci` (a 40 us burst at the steepest slope of 100 kHz FM at 7 MBd) stay LOCKED with every burst symbol flagged | `make test` (`impulse_ci`, `fm_impulse7_ci`) |
| Bursts of 20, 12 and 10 dB at 16, 64 and 256-QAM, 7 MBd | every burst above the detection level counted and flagged, no loop, gain or tap update in a frozen slot | 9 of 9 channels stay LOCKED and count one impulse each, ERASURE over every burst, no held word of the model moved in any frozen slot, every beat equal to the model | `make test` (`burst_hold_ci`) |
| Lead of the freeze over a burst, 10 to 20 dB, 1 and 7 MBd | no burst symbol updates a loop | 18 of 18 bursts raise an impulse (15 with the on-time test alone); 9 unfrozen symbols whose sample a burst reached (23 before), all in the 10 and 12 dB bursts at 16-QAM. Model | `make model-burst` (`burst_lead7`, `burst_lead1`) |
| Bursts of 40 and 100 us at 20 dB, 256-QAM at 7 MBd | stay LOCKED | model: 0 of 11 and 0 of 10 locked channels lose lock (1 and 6 with the coast on the integrator); design: the six channels of `burst_coast_ci` stay LOCKED through 100 us | `make model-burst`, `make test` (`burst_coast_ci`) |
| Burst longer than the longest freeze (200 us at 7 MBd, 1.5 ms at 1 MBd) | WARM, then LOCKED within 20,000 symbols | all four channels leave LOCKED at the longest freeze and lock again after 3,356 to 15,627 symbols, three of them through COLD | `make test` (`burst_long_ci`) |
| 20 dB burst in TRACK, 64 and 256-QAM at 1 and 7 MBd | locks at the same sweep position | all four lock without COLD | `make test` (`burst_track_ci`) |
| 20 dB burst in WARM after a dropout | relock through WARM | 1 MBd: both channels. 7 MBd: the 64 and 256-QAM channels fail the warm attempt and relock through COLD | `make test` (`burst_warm_ci`, group known) |
| Level steps of +10 and -10 dB, 256-QAM at 1 and 7 MBd | the channel locks, or stays LOCKED, with no loss of lock counted | stepped in acquisition: 4 of 4 lock; stepped while LOCKED: 4 of 4 lose lock, three relock through COLD and one through WARM | `make test` (`level_step_pm_ci`, `level_step_ci`, group known) |
| 10 us dropout, new phase and timing | loss within 2,048 symbols, warm relock within 20,000 | `dropout_ci`: loss after 0, 17 and 3 symbols, LOCKED again through WARM after 8,539, 2,378 and 3,419 symbols | `make test` (`dropout_ci`) |
| Relock through COLD after a loss with no save | within the lock bound from the loss | 4,097 and 3,073 symbols | `make test` (`cold_early_ci`) |
| Warm reacquisition at +12% with the sweep on (6173629) | within 20,000 symbols | 64-QAM after 2,432 (7 MBd) and 1,983 (1 MBd) symbols; 256-QAM falls from WARM to COLD and never relocks | `make test-top-long` (`warm12`) |
| 90-degree phase jump, 16, 64 and 256-QAM | every jump reported, with its direction where the turn of the outer points shows it | design: `phase_jump_ci` 12 of 16 (16-QAM 8 of 8, 256-QAM 4 of 8), `jump_frac_ci` (random fractions of a symbol) 16 of 16, every direction given right, no false alarm. Model over every jump case: 16-QAM 38 of 39, 64-QAM 24 of 26, 256-QAM 43 of 65, directions given for 6, all right; no false alarm in 1,951,872 locked symbols of the jump cases with `phase_jump_fa` and `phase_jump_fa31`, nor in 12,258,937 of the pull-in and FM runs | `make test` (`phase_jump_ci` in group known, `jump_frac_ci`), `make model-jump`, `make model-long` |
| Quarter-turn false lock, 16-QAM at +-14% and +-15%, roll-off 0.25, with the sweep at 0 and the offload off | never LOCKED on the alias, and true locks of the same case pass | full level: never LOCKED, one COLD on each of the four channels, and the true locks at +2% and +-10% LOCKED after 12,289 to 26,625 symbols with no COLD. At -33 and -40 dBFS: 8 of 8 alias channels never LOCKED (only 2 reached a lock decision within the 40,000 symbols), 6 of 6 true locks at 0 and +-10% LOCKED after 4,097 to 32,769 symbols with no COLD | `make test` (`band_edge_ci`, `band_pass_ci`, `band_low_ci`) |
| True lock under echoes at zero offset with the sweep off: the 600 ns -13 dB reflection of "Performance of a 256-QAM Demodulator/Equalizer in a Cable Environment" (Table 3-5) at 90, 120, 240 and 270 degrees, 16-QAM at 24 dB and 64-QAM at 26 dB from 1 to 7 MBd, and half-symbol echoes of -8 dB at +-90 degrees and -10 dB at +90 degrees, 16-QAM at 7 MBd and 24 dB | every channel passes the band-edge check and locks within its lock bound, with no COLD | 23 of 23 channels LOCKED in their first attempt with no COLD: the single 1 MBd channel at 4 Msps after 2,049 symbols, the 16 reflection channels after 2,049 to 5,121 (one 64-QAM channel at 11,265, bound 12,288), the 6 half-symbol echo channels after 3,073 to 7,169 | `make test` (`refl_lock1_ci`, `refl_lock_ci`, `short_echo_ci`) |
| Output beats against the bit-exact model | every beat of every channel | every beat of the 45 top-level CI tests and of the 13 known tests matched | `make test` |
| Ports in reset, an APB access that meets a reset, SNAP_STATUS through a capture | no port accepts or presents a transfer in any cycle of reset, a held access completes after the wait state, SNAP_STATUS shows BUSY or DONE throughout | `reset_access`: 11 rounds of resets in the setup and the access phase of a held IRQ_ENABLE write, idle and in mid-traffic, with and without a stalled output beat; `pready`, `irq`, `s_axis_tready` and `m_axis_tvalid` low in every cycle of reset, the write lands after the reset in all six held-write rounds. `snap_status`: 16 captures read back to back, every read shows BUSY or DONE. Every top-level test checks the four outputs in every cycle of reset | `make test` (`reset_access`, `snap_status`) |
| Setup slack at 2083 ps, ASAP7 slow corner | no negative slack | +12.0 ps worst, on the equalizer lane products, no failing endpoint, 482,795 cells, 103,585 registers, 100,063 um^2 | `make synth` |
| Layout at 2083 ps, whole design with the units kept, setup and hold at WC and BC | every net routed, no router DRC violation, no negative slack | passes: 623,572 cells and 19 memory macros (18 RAMs, one register file), 111,781 um^2 at 43.9% utilisation; setup +2.9 ps (WC) and +436.1 ps (BC), hold +34.4 ps (WC) and +16.2 ps (BC); 0 DRC violations, 0 unrouted nets, 0 opens, every top-level net of the routed netlist with one driver; 1,623 s on four cores beside a CI run | `make pnr` |
| Power grid of the layout | every supply pin of the cells and macros on the grid | every VDD and VSS shape and pin connected, no grid via left out, every memory macro reached by at least 44 vias per supply net | `make pnr` |
| Hold buffers of the layout | counted, with their cause | 90,920 buffers added by hold repair, 14.6% of the cells; by a one-in-20 sample of their paths, 95.3% between registers, 3.3% from data inputs, 0.6% from `rst_n`, 0.7% on no timed path (see Known Issues) | `make pnr`, `make pnr-hold` |
| Netlist equal to the RTL | each routed netlist proved | routed netlist of `make pnr`: every unit proved in place with the other units as black boxes, and the top level over the nine unit boxes, 10 of 10 in 1,196 s. The flat netlist of 457,444 cells gave no answer within 2,400 s on an earlier revision and was not rerun (see Known Issues) | `make eq-routed`, `make eq` |
| Routed netlist against the model | passes one top-level test | routed netlist of `make pnr`: `smoke16` in full, 644,268 cycles and 28,785 beats, every beat equal to the model, in 1,485 s | `make gate GATE_NETLIST=build/pnr/tqm_top/routed.v` |
| Control outputs after a reset from X | every control output known | RTL and routed netlist of `make pnr`: 4,040 cycles after a one-edge reset, 7 reads, 25 beats, no X on any control output | `make test` (`xreset-rtl`), `make xreset-gate GATE_NETLIST=build/pnr/tqm_top/routed.v` |
| Issue spacing and context isolation | proved | proved unbounded at 2 and 3 channels in CI, 22 property groups, 848 s in the CI run below; each proved property also runs as a concurrent assertion in the ctx unit testbench in both simulators | `make formal` |
| Line and branch coverage of `rtl/` | 90% and every cover point | 98.4% of lines (1,335 of 1,357), 95.7% of branches (815 of 852), every cover point hit. The 17 missed lines of the sequencer are the arms of its cosine table, a function called from continuous assignments | `make coverage` |
| Mutant table, 30 rows | every fault caught, at most two waived | 27 caught, 1 proved equivalent (M018, proof rerun on this revision), 2 waived | `make mutants` |
| CI run time | aim of 30 minutes | 3,934 s for `make ci` in a full `.ci/run` on a clean clone of this revision's RTL and tests with an empty HOME, on the 8-core host with `CI_JOBS=4` and `TOP_JOBS=2` beside the layout, equivalence and gate-level runs: lint 25 s, test 2,496 s (62 results and 13 known, all passing), elab 1 s, formal 848 s, coverage 4 s, mutants 560 s. Over the aim | `.ci/run` |

The area of each unit is given below, from `make synth-area` on revision
6173629 and on revision 2ed81ec, which keeps the units apart and so totals
more than the flat run of `make synth`. The context store includes the RAM
macros. It was not rerun on this revision, whose flat run has 13,549 more
cells than that of revision 6173629.

| Unit | Cells at 2ed81ec | Cells at 6173629 | Area at 2ed81ec (um^2) | Area at 6173629 (um^2) | Registers at 6173629 |
| --- | ---: | ---: | ---: | ---: | ---: |
| tqm_ctx | 93,496 | 93,360 | 39,792 | 39,786 | 25,170 |
| tqm_eq | 147,278 | 147,883 | 21,682 | 21,711 | 22,307 |
| tqm_car | 69,949 | 72,135 | 10,501 | 10,775 | 17,534 |
| tqm_tim | 40,332 | 40,241 | 6,191 | 6,184 | 7,447 |
| tqm_reg | 53,861 | 53,643 | 7,671 | 7,655 | 13,821 |
| tqm_car_mix | 22,480 | 22,391 | 2,992 | 2,993 | 2,729 |
| tqm_agc | 20,267 | 20,182 | 2,934 | 2,896 | 3,106 |
| tqm_sup | 7,467 | 7,443 | 1,209 | 1,209 | 2,292 |
| tqm_slc | 4,818 | 4,833 | 696 | 694 | 957 |
| top level | 7,339 | 7,366 | 1,087 | 1,088 | 2,093 |
| total | 467,287 | 469,477 | 94,756 | 94,990 | 97,456 |

That run, with the units kept apart, reported -309.9 ps on the fan-out of the
lane mode flop of the equalizer (`square_q`), a flop that this revision no
longer has, so the run gives the area only.

## Known Issues

This revision is not release 1.0. Every feature of the requirements is
built and tested at the top level, and no data corruption or hang is known,
but the figures below are missed. Each entry gives the issue and its reason.
None of them fails CI. The tests of group known in `dv/harness/tests.txt` run
in CI and record xfail without failing it when missed targets are their only
failures. Any other failure of a known test fails CI.

In the `make test` run of this revision every one of the 13 known tests
recorded xfail, each with every beat equal to the model. The table gives the
targets that each of them missed.

| Test | Missed targets |
| --- | --- |
| `mer_cl1_ci` | 256-QAM at 7 MBd never locks, and its MER register reads 23.71 dB against 31.02 dB of the floating-point receiver |
| `mer_cl2_ci`, `mer_refl_ci`, `mer_micro_ci` | 256-QAM at 7 MBd never locks |
| `mer_cl3_ci` | 256-QAM at 7 MBd never locks, and the MER register of 64-QAM at 1 MBd reads 30.56 dB against 31.15 dB |
| `fm_ci` | the 256-QAM channel at 1 MBd with FM never locks |
| `fm_impulse1_ci` | the 256 and 64-QAM channels at 1 MBd with FM never lock |
| `echo_sweep_ci` | 256-QAM at +5% and -5% never locks within 100,000 symbols |
| `phase_jump_ci` | the two 256-QAM channels report 1 and 3 of their 4 jumps |
| `level_step_ci` | two channels leave lock after the +10 dB step |
| `level_step_pm_ci` | the four channels stepped while LOCKED leave lock and count a loss |
| `hum_ci` | the 256-QAM channels under square hum leave lock |
| `burst_warm_ci` | the 64 and 256-QAM channels at 7 MBd count a COLD |

- Pull-in misses its figures at the cross constellations. 32 and 128-QAM
  have no usable frequency detector, because their fourth-power line is
  weaker than its own self-noise, so their pull-in rests on the carrier loop
  and the sweep. The loop alone pulls in about 1% of Rs at 32-QAM and 0.25%
  at 128-QAM (`pullin_cross` in `make model-long`), so with 4% sweep steps
  32-QAM locks at +-5% but not at +-2.5% or +-18%, and 128-QAM at no
  offset away from zero (`pullin5_all_*`, `pullin18_all_*`). A gap detector
  that pairs each outer symbol with the last one up to four symbols back
  was studied in the floating-point receiver (`--fd gap`): it helps 32-QAM
  and the 256-QAM hand-over, but 128-QAM still never reached its hand-over
  MER there, so it was not built.
- On revision 6173629, 256-QAM missed its pull-in at some offsets: -5% and
  -2.5% at 7 MBd in `pullin5`, +2.5% at 7 MBd and -5% at 1 MBd in
  `pullin5_all_*`, +18% at 1 MBd in `pullin18` and at 7 MBd in
  `pullin18_all_7`. The frequency aid ends once the detector's coherence
  passes its lock threshold, which it does below about 5% of Rs, so the up
  to 2% of Rs that the sweep leaves rests on the carrier loop alone. On this
  revision every channel of `pullin_ci` locks within its bound, but the long
  pull-in cases were not rerun.
- The acquisition rules of the revised plan beyond the equalizer are not
  built: the sweep in windows, whose fine positions only preset the fine
  loop and whose window steps alone restart the equalizer; the snapshot of
  the hand-over taps with a taps-only restore after a TRACK timeout; a
  frequency detector weighted by symbol magnitude for every constellation,
  with a frequency-rate term in its aid; and the WARM start from the
  coasted live frequency less the restored coarse frequency. Every sweep
  position still starts from a context init, and WARM restores the saved
  frequencies.
- Under 100 kHz peak-to-peak residual FM a 1 MBd channel never leaves
  ACQUIRE, because the frequency aid is first order and lags the FM ramp by
  about 0.04 cycles per symbol (`fm_ci`, `fm100k_1mbd`, `fm_impulse1_ci`).
  Second-order aids and a third-order loop in ACQUIRE were tried in the
  floating-point receiver and wandered before the equalizer converged. The
  freeze under 1 MBd FM is therefore untested.
- At 256-QAM and 7 MBd no echo model locks within the 30,000 symbols of
  `mer_cl1_ci` to `mer_micro_ci`. The floating-point receiver converges
  there on CableLabs 1 only. Over the whole 60,000 symbols of each case the
  model locks CableLabs 1 to 3 after 36,865 to 53,249 symbols and the
  reflection and the micro-reflection never. The other 15 echo channels
  lock within their bounds. The main tap at 7 MBd is 12 for 256-QAM, which
  leaves 1.5 symbols of FFE behind the main path, because the flat channel
  sets it: on the model main tap 10 locks CableLabs 1 after 4,097 symbols
  but costs 0.15 to 0.3 dB of MER on AWGN and misses `mer256_ci`, and main
  tap 4 locks all five models but loses more than 1 dB against theory on
  `ser256_ci`. The
  blind DFE does not yet cancel the late echoes fast enough at 256-QAM, and
  the other constellations use main tap 4 at 7 MBd. In `mer_cl3_ci` the
  MER register of 64-QAM at 1 MBd also reads 0.59 dB below the receiver,
  one window at the end of the run, while its soft MER is 0.31 dB below.
- On revision 6173629 the 256-QAM channels failed their warm reacquisition
  after a dropout at +12% (`warm12`) and at 7 MBd in the long `dropout`
  case, where they relocked through COLD; neither was rerun on this
  revision. In `dropout` the 5.36 MBd channel at +12% first locks after
  39,937 symbols, beyond its bound of 16,384, and in `phase_jump_fa` the
  256-QAM 7 MBd channel first locks after 21,505.
- The phase-jump detector does not report every jump. On the model it
  reports 38 of 39 jumps at 16-QAM, 24 of 26 at 64-QAM and 43 of 65 at
  256-QAM over the jump cases on symbol instants and at random fractions of
  a symbol (`make model-jump`). A jump near the middle between two symbol
  instants turns both neighbours by a few degrees only, and at 256-QAM the
  slicer error of a turned symbol is bounded by its decision cell, so these
  bursts stay within the noise of a six-symbol window. The threshold sits
  just above the largest noise windows of the clean runs (29 times the mean
  error energy at 256-QAM), and every lower setting tried gave false alarms.
  A direction is given only where two adjacent symbols carry opposite turns
  inside their decision cells: 6 of the 39 jumps at 16-QAM and none at 64
  and 256-QAM, all 6 right. `phase_jump_ci` stays in group known, with 4 of
  its 8 jumps at 256-QAM reported on the design. The model gave no report
  without a jump in 12.3 million locked symbols of the pull-in and FM runs,
  and one at the start of the 10 us dropout of the 64-QAM channel of
  `dropout` (`make model-long`).
- A +10 dB level step while LOCKED takes two channels out of lock right
  after the freeze of the step reaches its longest length
  (`level_step_ci`), and 6% square hum takes 256-QAM out of lock at 1 and
  7 MBd (`hum_ci`; its sine and triangle channels cost at most 0.22 dB).
  The gain is not reseeded at the end of the freeze, so in
  `level_step_pm_ci` every step of +10 or -10 dB while LOCKED at 1 and
  7 MBd ends in WARM, and three of the four channels then go to COLD. The channels stepped in acquisition lock
  after at most 13,313 symbols in both tests. On the model, a gain reseeded
  from a free-running power average
  at the end of the freeze came within 0.2 dB, but the channels still lost
  lock, because 1,024 symbols of coasting leave the carrier up to 6.6
  degrees and the timing up to 0.05 samples off. A -10 dB step raises no
  freeze, and treating a 9 dB drop as an impulse lost the warm relock of
  `dropout_ci` channel 0. Neither was built. Under 6% square hum the 1 MBd
  256-QAM channel goes to WARM on most hum edges, where the amplitude steps
  by 12%, and the phase-jump detector reports the edges as jumps. A faster
  gain loop does not help: with `agc_shift` 9 or 8 the same channel still
  went to WARM 6 and 5 times in 30,000 symbols on the model, because the
  short error average, with its time constant of 32 symbols, crosses the
  loss level before the gain loop follows the step.
- A 20 us burst at 20 dB in the WARM that follows a dropout makes the 64-
  and 256-QAM channels at 7 MBd fail their warm attempt, and they relock
  through COLD (`burst_warm_ci`). The 1 MBd channels relock through WARM.
- The band-edge check has no condition on the size of the band-edge
  correlation. Where the correlation vanishes, for example with the timing
  a quarter symbol off, or at roll-off 0.12 with an offset beyond the
  roll-off, the check passes or fails by noise, about one time in four, for
  a true lock and a quarter-turn lock alike. A floor on the size was not
  built, because it would hold a true lock with a vanishing correlation in
  TRACK until its timeout, and no such lock was found in the cases run.
- The check decides on one average over 256 symbols. By the design
  review's count, 16-QAM at roll-off 0.15 and 16 dB Es/N0 with noise over
  the whole input band at 1 MBd and 20 Msps rejects a true lock in 1.2% of
  its attempts (2.3% at the worst rounding of the fine frequency), and each
  rejection costs one more attempt. A longer average lags the offload of
  the fine frequency by more than the window allows, so it was not built.
- In `band_low_ci` only 2 of the 8 quarter-turn channels at -33 and
  -40 dBFS reach a lock decision within the 40,000 symbols of the test, so
  the check at a low level is shown in CI on those two. A longer run of the
  same aliases on the model at -12 to -48 dBFS, outside the test list,
  rejected every quarter-turn decision.
- A level sweep on the model outside the test list found one 256-QAM
  channel at 7 MBd and -16 dBFS that stays in TRACK near 24 dB and times
  out without locking, with the band-edge check of this revision and with
  the earlier one. Its cause has not been found.
- With the offload on, a 16-QAM quarter-turn lock at +13% to +18% never
  reaches the hand-over, so `band_edge18` (the +18% case with the sweep at
  0) never locks without the band-edge check acting, and the check is shown
  on the cases of `band_edge_ci` with the offload off.
- The long `impulse` case was run on the model only (`make model-burst`):
  every channel counts all three bursts and stays LOCKED, and
  the 10 dB burst at symbol 50,000 carries ERASURE on 188, 67 and 149 beats
  at 7, 1 and 5.06 MBd. It has not been run on the design. The long `hum_*`
  cases and the long phase-jump cases were not run on this revision.
- The clock is met in synthesis with +12.0 ps, short of the 100 ps margin
  aimed at. Every endpoint within 50 ps of failing is an equalizer lane
  product, whose Booth digits are recoded after the operand flop (fan-out
  37 to 39). The paths within 100 ps of failing move by tens of picoseconds
  between synthesis runs that change other units. One cause was found:
  synthesis joins a flop with another that holds the same bits, such as the
  odd bits of a Booth operand and the sign fields of its registered digits,
  so one flop drove both an operand and whole rows of partial products (a
  fan-out of 31 in the frequency detector, which reached -63.4 ps in one
  run). The frequency detector's operands and the gain control's gain
  digits are now kept apart from their digits. The same joining remains
  possible in the coarse mixer, the Farrow interpolator, the CMA
  deviation, the derotator, the sequencer and the phase-jump detector, none
  of them within 90 ps of failing in the last run.
- The layout meets setup at WC by +2.9 ps only, on the write address of the
  first bank of the context store's input buffer, with the configuration
  registers of the APB register block next (+8.4 ps). Hold repair adds 90,920
  buffers, 14.6% of the cells of the layout. `make pnr-hold` read the
  earliest path through every twentieth of them: 4,332 of 4,546 lie between
  two registers, where the capturing register's clock comes a median 21 ps
  (at most 41 ps) after the launching one, 152 come from data inputs, 28
  from `rst_n` and 34 lie on no timed path. The count therefore comes from
  the many short register-to-register paths of the pipeline at the fast
  corner, not from the ports or the reset.
- No IR-drop analysis has been run on the power grid.
- The flat netlist is not proved equal to the RTL. The checker gave no
  answer on it within its budget in three runs on an earlier revision: with
  no reset (3,641 s, after the host ran out of memory), with the reset held
  for one edge (2,280 s) and with unset registers chosen after reset
  (2,400 s). The routed netlist is proved unit by unit instead, and each of
  those proofs needs the stages of its own piece's synthesis as hints:
  without them the checker gave no answer on `tqm_car` within 3,620 s. A
  unit synthesized as its own top takes the default interface widths (8-bit
  context segments), so unit layouts from `make pnr PNR_BLOCKS=...` do not
  represent the design's units.
- A failing group of the context-store proof ends without a trace, because
  the witness conversion of the proof tool fails on a model with assertions
  removed; the all-assertions task (`make formal FORMAL_TASKS=ch3`) gives
  the trace.
- Two surviving mutants are waived with their reasons in
  `dv/mutants/waivers.tsv`, and one is proved equivalent
  (`dv/mutants/equivalent.tsv`). The proofs use Yosys's equivalence passes
  directly, because the partitioned runs of eqy did not finish.
