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
| Digital AGC after the matched filter, impulse and signal-loss detection ahead of it, band-edge power averages, reseed after the longest freeze | built |
| 16-tap T/2 FFE and 24-tap DFE on 24 shared complex MAC lanes, CMA then LMS with a fine step near lock, saturating coefficients, live and saved rows, tap energy | built |
| Carrier loop with the fourth-power frequency detector, decision-directed phase tracking, third-order tracking in LOCKED and WARM, 24-bit DCO that coasts on a smoothed slope during a freeze, frequency offload into the coarse mixer, saved and restored frequency | built |
| Sweep of the coarse frequency over +-16% in 4% steps, with skip bits and dwell expiry through COLD | built |
| Phase-jump detector on a burst of slicer-error energy in LOCKED, with the direction from the phase-error doublet | built, misses part of the 256-QAM jumps and its direction is unreliable (see Known Issues) |
| Slicer for 16, 32 cross, 64, 128 cross and 256-QAM, 10-bit soft output, MER over 1,024 symbols in dB | built |
| Sequencer OFF, ACQUIRE, TRACK, LOCKED, WARM, COLD with the freeze overlay, divergence detection, band-edge check against the fine frequency | built |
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
document), the unit and top-level tests, the synthesis elaboration check, the
proof of the context store at two channels, line and branch coverage with the
test plan's cover points, and the mutant table. Each step prints its run
time.
`.ci/run` installs what these need and calls it. Three targets stay outside CI
because of their run time: `make synth` synthesizes the full design
(`make synth-area` keeps the units apart to give the area of each),
`make test-top-long` runs the long MER, SER and recovery cases on the design,
and `make model-long` runs the long recovery cases on the bit-exact model
alone. The tools behind each step are listed in `tools/README.rst`.

## Measured Results

The table gives each figure with the requirement it answers and the make
target that measured it. The floating-point receiver is
`dv/stim/tqm_float_rx.py` on the same case. The long runs of
`make test-top-long` were made on the design at the previous revision
(0e8ee3e), before the delay-line, band-edge, freeze and phase-jump changes.
The bit-exact model of this revision, run on the same stimulus, gives the
same error counts and lock times on every SER and MER case of that set.
Where a row says design and model, `make model-long` on this revision gave
the same figure as the design.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MER, 256-QAM, 31.4 dB Es/N0, 7 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.15 dB) | 30.86 dB (MER register), 30.74 dB (soft outputs) over 4,999 locked symbols | `make test` (`mer256_ci`) |
| MER, 256-QAM, 31.4 dB, 1 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.22 dB) | 30.91 dB (register), 30.84 dB (soft) over 40,007 locked symbols | `make test-top-long` (`mer256`) |
| SER on AWGN, Fs/Rs 2.86, 16 channels each | agrees with theory | SER and implementation loss: 16-QAM 1.48e-3 (0.26 dB), 32-QAM 1.49e-3 (0.29 dB), 64-QAM 1.30e-3 (0.22 dB), 128-QAM 1.36e-3 (0.22 dB), 256-QAM at 30.1 dB 2.13e-3 (0.56 dB), each inside the 99% band of theory with the 1 dB allowance of the check | `make test` (`ser16_ci` to `ser256_ci`) |
| SER on AWGN, Fs/Rs 2.86, 160,000 symbols per mode | agrees with theory | 16-QAM 1.43e-3 (0.23 dB), 32-QAM 1.40e-3 (0.25 dB), 64-QAM 1.28e-3 (0.21 dB), 128-QAM 1.46e-3 (0.27 dB), 256-QAM 1.81e-3 (0.44 dB), each inside the 99% band | `make test-top-long` (`ser16_2p86` to `ser256_2p86`) |
| SER on AWGN, Fs/Rs 20, 160,000 symbols per mode | agrees with theory | 16-QAM 1.45e-3 (0.24 dB), 32-QAM 1.46e-3 (0.28 dB), 64-QAM 1.32e-3 (0.23 dB), 128-QAM 1.62e-3 (0.35 dB), 256-QAM 1.82e-3 (0.44 dB), each inside the 99% band | `make test-top-long` (`ser16_20` to `ser256_20`) |
| Lock from a cold start on AWGN at zero offset | every channel within the bound of the sequencer chapter (8,192, 8,192, 12,288, 12,288 and 16,384 symbols for 16 to 256-QAM) | 80 of 80 channels in CI, at most 3,073, 4,097, 6,145, 4,097 and 7,169 symbols; 160 of 160 in the long SER set, at most 4,097, 4,097, 6,145, 8,193 and 10,241 | `make test`, `make test-top-long` |
| LMS lock, carrier within +-5% of Rs, 64 and 256-QAM, 1 and 7 MBd | within 100,000 symbols | 14 of 16 channels, at 7,169 to 34,533 symbols; 256-QAM at 7 MBd at -5% and -2.5% not locked after 110,000 (design and model) | `make test-top-long`, `make model-long` (`pullin5`) |
| LMS lock, carrier within +-18% of Rs | within 400,000 symbols | 15 of 16 channels, at 29,224 to 293,829 symbols; 256-QAM at 1 MBd at +18% not locked after 420,000 (design and model) | `make test-top-long`, `make model-long` (`pullin18`) |
| MER cost of 100 kHz peak-to-peak 120 Hz FM, 256-QAM, 31.4 dB | at most 1 dB | 7 MBd: 0.31 dB from the MER register (30.73 against 31.04 dB), none from the soft outputs (30.84 against 30.79 dB over 100,006 symbols, design and model). 1 MBd: the channel with FM does not lock | `make test-top-long`, `make model-long` (`fm100k_7mbd`, `fm100k_1mbd`) |
| Impulse bursts of 1 to 40 us at 20 dB while LOCKED | ridden through, erasures flagged | `impulse_ci` and `fm_impulse7_ci` (a 40 us burst at the steepest slope of 100 kHz FM at 7 MBd) stay LOCKED with every burst symbol flagged. The long `impulse` case, on the design of this revision, keeps all three channels LOCKED | `make test` (`impulse_ci`, `fm_impulse7_ci`), `make test-top-long` (`impulse`) |
| 10 us dropout, new phase and timing | loss within 2,048 symbols, warm relock within 20,000 | 7 MBd and 5.36 MBd 256-QAM: loss after 0 and 17 symbols, LOCKED again after 2,394 and 2,377 through WARM. 1 MBd 64-QAM: out of lock before the dropout | `make test` (`dropout_ci`, group known) |
| 90-degree phase jump, 16 and 256-QAM | reported (with its direction, in the specification) | CI case: 10 of 16 jumps reported, 7 with the right direction (8 of 8 at 16-QAM, 2 of 8 at 256-QAM). Long cases on the design of this revision: 16-QAM 18 of 18 reported (12 right), 256-QAM 21 of 36 reported (11 right). No false alarm in 99,732 locked symbols of the CI case and 376,458 of `phase_jump_fa` | `make test` (`phase_jump_ci`, group known), `make test-top-long` (`phase_jump_p90`, `phase_jump_m90`, `phase_jump_fa`) |
| Quarter-turn false lock, 16-QAM at +-14% and +-15% with the sweep at 0 | never LOCKED on the alias | never LOCKED, COLD counted on all four channels; true locks of the same case at +2% and +-10% pass the check | `make test` (`band_edge_ci`, `band_pass_ci`) |
| Output beats against the bit-exact model | every beat of every channel | every beat of every CI test and of every known test matches | `make test` |
| Setup slack at 2083 ps, ASAP7 slow corner | no negative slack | -22.5 ps worst over 5 failing endpoints, -70.2 ps total, 454,741 cells, 96,690 registers, 94,101 um^2 | `make synth` |
| Issue spacing and context isolation | proved | proved unbounded at 2 channels in CI, and at 3 channels on request (41 minutes on a loaded host) | `make formal`, `make formal FORMAL_TASKS="ch2 ch3"` |
| Line and branch coverage of `rtl/` | 90% and every cover point | 99.4% of lines (1,232 of 1,240), 95.7% of branches (802 of 838), every cover point hit | `make coverage` |
| Mutant table, 30 rows | every fault caught, at most two waived | 27 caught, 1 proved equivalent (M018, proof rerun on this revision), 2 waived | `make mutants` |
| Simulation speed | | 16,800 to 30,000 cycles/s per test, three tests at a time on an 8-core host | `make test` |

The area of each unit is given below, from `make synth-area`, which keeps the
units apart and so totals more than the flat run of `make synth`. The
context store includes the RAM macros. The columns before are from the
previous revision, whose timing and equalizer units carried their delay
lines from the context read to the write of their loop state. The two lines
now have segments of their own (TIM line, read at 17 and written at 19, and
EQ line, read at 22 and written at 31). Their loop-state segments became
small enough for flops, which moves cells into the context store.

| Unit | Cells before | Cells | Area before (um^2) | Area (um^2) | Registers |
| --- | ---: | ---: | ---: | ---: | ---: |
| tqm_ctx | 77,743 | 93,496 | 40,482 | 39,792 | 25,170 |
| tqm_eq | 160,085 | 147,278 | 23,816 | 21,682 | 22,296 |
| tqm_car | 69,578 | 69,949 | 10,427 | 10,501 | 17,630 |
| tqm_tim | 60,415 | 40,332 | 9,349 | 6,191 | 7,447 |
| tqm_reg | 55,358 | 53,861 | 7,760 | 7,671 | 13,821 |
| tqm_car_mix | 22,538 | 22,480 | 3,000 | 2,992 | 2,729 |
| tqm_agc | 17,167 | 20,267 | 2,463 | 2,934 | 3,189 |
| tqm_sup | 6,230 | 7,467 | 1,028 | 1,209 | 2,292 |
| tqm_slc | 4,863 | 4,818 | 695 | 696 | 957 |
| top level | 7,372 | 7,339 | 1,090 | 1,087 | 2,093 |
| total | 481,349 | 467,287 | 100,110 | 94,756 | 97,624 |

In the flat run of `make synth` the register count fell from 103,088 to
96,690.

## Known Issues

Each entry gives the issue and its reason. None of them fails CI. The tests
of group known in `dv/harness/tests.txt` run in CI and record their verdict
without failing it.

- The clock is missed by a small margin. `make synth` reports -22.5 ps of
  worst setup slack at 2083 ps over five endpoints: the products of the
  frequency detector's v and the CMA deviation products of the equalizer.
  This follows three passes of pipelining. The third pass reached +24.6 ps
  with no failing endpoint on its own branch, before the band-edge, freeze,
  jump and delay-line changes were merged, and the same paths moved by up to
  180 ps between runs in which only other units changed.
- The phase-jump detector reports every 16-QAM jump of `phase_jump_ci` but
  only 2 of 8 at 256-QAM, where a turned symbol's slicer error cannot exceed
  its decision cell. Its direction is right for 7 of the 10 reports. The
  stimulus places each jump on a symbol instant, where the error pattern of
  a +90 and a -90-degree jump looks the same, so no rule on the phase error
  of the neighbouring symbols separates them (`phase_jump_ci`,
  `phase_jump_p90`, `phase_jump_m90`). In `make model-long` the detector
  reported one event on 6 of the 8 64-QAM channels of `pullin18` and on the
  FM channel of `fm100k_7mbd`, which have not been classified as false
  alarms or cycle slips.
- The cross constellations (32 and 128-QAM) have no usable frequency
  detector, because their fourth-power line is weaker than its own
  self-noise, so their pull-in rests on the carrier loop alone and is not
  measured.
- 256-QAM at 7 MBd at -5% and -2.5% of Rs does not lock within 110,000
  symbols, and 256-QAM at 1 MBd at +18% not within 420,000 (`pullin5`,
  `pullin18`). In CI, `pullin_ci` leaves 256-QAM at -2% unlocked within its
  run.
- Under 100 kHz peak-to-peak residual FM a 1 MBd channel never leaves
  ACQUIRE, because the frequency aid is first order and lags the FM ramp by
  about 0.04 cycles per symbol (`fm_ci`, `fm100k_1mbd`, `fm_impulse1_ci`).
  The freeze under 1 MBd FM is therefore untested.
- With the CableLabs 2 echo and the sweep on, the 256-QAM channels do not
  lock and the 64-QAM channels lock after 19,592 and 30,885 symbols
  (`echo_sweep_ci`, `echo_sweep`).
- A +10 dB level step while LOCKED, and 6% hum at 1 MBd, can take a channel
  out of lock (`level_step_ci`, `hum_ci`). In `level_step_ci` two channels
  leave LOCKED right after the freeze of the step reaches its longest
  length. In `dropout_ci` the 1 MBd 64-QAM channel is out of lock when the
  dropout comes. In the long `dropout` case the 256-QAM 7 MBd channel fails
  its WARM attempt and relocks through COLD, 5,829 symbols after the
  dropout, and the 5.36 MBd channel at +12% first locks after 39,937
  symbols, beyond its bound of 16,384.
- After a 100 us burst at 7 MBd, 6 of 11 256-QAM channels lost lock on the
  model, because the integrator on which the DCO coasts carries its own
  noise over 750 symbols.
- Impulse detection uses the on-time interpolant only, not the larger of the
  mid and on-time powers, and its short power average lets one or two burst
  symbols into the loops before the freeze starts.
- With the offload on, a 16-QAM quarter-turn lock at +13% to +18% never
  reaches the hand-over, so `band_edge18` (the +18% case with the sweep at
  0) never locks without the band-edge check acting, and the check is shown
  on the cases of `band_edge_ci` with the offload off.
- In the long `impulse` case the 10 dB burst on the 256-QAM channel is not
  counted as an impulse (2 of 3 counted), although the channel stays LOCKED.
  In `phase_jump_fa` the 256-QAM 7 MBd channel first locks after 21,505
  symbols, beyond its bound of 16,384, and the 1 MBd channels with FM never
  lock.
- Of the long recovery cases, `hum_*`, `warm12`, `false_lock` and `dropout`
  were not run on the design of this revision; `dropout` was run on the
  previous one and on the model of this one, with the figures above.
- The proof of the context store at four channels did not finish within 15
  minutes on an earlier revision, and the proof at three channels now takes
  about 40 minutes with nine segments, so CI proves two channels and the
  three-channel proof runs on request.
- Two surviving mutants are waived with their reasons in
  `dv/mutants/waivers.tsv`, and one is proved equivalent
  (`dv/mutants/equivalent.tsv`). The proofs use Yosys's equivalence passes
  directly, because the partitioned runs of eqy did not finish.
- `make pnr`, the equivalence check of a netlist and gate-level simulation
  have not been run.
