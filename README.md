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
              context RAMs: TIM, EQ, COEF (live and saved rows), AGC, CAR, SLC, SUP
```

## Features

The table lists what the RTL contains.

| Feature | State |
| --- | --- |
| AXI4-Stream input, 12-bit I/Q with a 4-bit channel tag, never stalled | built |
| 16 channel contexts, slot scheduler with the issue spacing rule, context isolation by construction | built |
| Coarse mixer on the read side of the sample buffer, cubic Farrow interpolator, 24-tap T/2 root-raised-cosine matched filter with four banks, Gardner detector, PI loop with acquisition and tracking gains, 32-bit NCO | built |
| Digital AGC after the matched filter, impulse and signal-loss detection ahead of it, band-edge powers, reseed after the longest freeze | built |
| 16-tap T/2 FFE and 24-tap DFE on 24 shared complex MAC lanes, CMA then LMS with a fine step near lock, saturating coefficients, live and saved rows, tap energy | built |
| Carrier loop with the fourth-power frequency detector, decision-directed phase tracking, third-order tracking in LOCKED and WARM, 24-bit DCO, frequency offload into the coarse mixer, saved and restored frequency | built |
| Sweep of the coarse frequency over +-16% in 4% steps, with skip bits and dwell expiry through COLD | built |
| Phase-jump correlator on the raw phase error, reported with its direction | built, detects few jumps (see Known Issues) |
| Slicer for 16, 32 cross, 64, 128 cross and 256-QAM, 10-bit soft output, MER over 1,024 symbols in dB | built |
| Sequencer OFF, ACQUIRE, TRACK, LOCKED, WARM, COLD with the freeze overlay, divergence detection, band-edge check | built |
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

It runs lint (Verilator `-Wall` and slang on the three builds, and a parse and
layout check of every SystemVerilog file in Verible), the unit and top-level
tests, the synthesis elaboration check, the proofs of the context store, line
and branch coverage with the test plan's cover points, and the mutant table.
`.ci/run` installs what these need and calls it. Three targets stay outside CI
because of their run time: `make synth` synthesizes the full design
(`make synth-area` keeps the units apart to give the area of each),
`make test-top-long` runs the long MER, SER and recovery cases on the design,
and `make model-long` runs the long recovery cases on the bit-exact model
alone. The tools behind each step are listed in `tools/README.rst`.

## Measured Results

The table gives each figure with the requirement it answers and the make
target that measured it. The floating-point receiver is
`dv/stim/tqm_float_rx.py` on the same case. Figures marked (model) come from
the bit-exact model alone, which matches the design beat for beat on every
CI test, because the runs take hours on the design.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MER, 256-QAM, 31.4 dB Es/N0, 7 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.15 dB) | 30.86 dB (MER register), 30.74 dB (soft outputs) over 4,999 locked symbols | `make test` (`mer256_ci`) |
| MER, 256-QAM, 31.4 dB, 1 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.22 dB) | 30.91 dB (register), 30.84 dB (soft) over 40,007 locked symbols | `make test-top-long` (`mer256`) |
| SER on AWGN, Fs/Rs 2.86, 16 channels each | agrees with theory | SER and implementation loss: 16-QAM 1.48e-3 (0.26 dB), 32-QAM 1.49e-3 (0.29 dB), 64-QAM 1.30e-3 (0.22 dB), 128-QAM 1.36e-3 (0.22 dB), 256-QAM at 30.1 dB 2.13e-3 (0.56 dB), each inside the 99% band of theory with the 1 dB allowance of the check | `make test` (`ser16_ci` to `ser256_ci`) |
| Lock from a cold start on AWGN at zero offset | every channel within the bound of the sequencer chapter (8,192, 8,192, 12,288, 12,288 and 16,384 symbols for 16 to 256-QAM) | 80 of 80 channels, at most 3,073, 4,097, 6,145, 4,097 and 7,169 symbols | `make test` (`ser16_ci` to `ser256_ci`) |
| SER on AWGN, Fs/Rs 20 | agrees with theory | not run | `make test-top-long` |
| LMS lock, carrier within +-5% of Rs, 64 and 256-QAM, 1 and 7 MBd | within 100,000 symbols | 14 of 16 channels, at 7,169 to 34,533 symbols; 256-QAM at 7 MBd at -5% and -2.5% not locked after 110,000 (model) | `make model-long` (`pullin5`) |
| LMS lock, carrier within +-18% of Rs | within 400,000 symbols | 15 of 16 channels, at 29,224 to 293,829 symbols; 256-QAM at 1 MBd at +18% not locked after 420,000 (model) | `make model-long` (`pullin18`) |
| MER cost of 100 kHz peak-to-peak 120 Hz FM, 256-QAM, 31.4 dB | at most 1 dB | 7 MBd: 0.31 dB from the MER register (30.73 against 31.04 dB), none from the soft outputs (30.84 against 30.79 dB), model. 1 MBd: the channel with FM does not lock | `make model-long` (`fm100k_7mbd`, `fm100k_1mbd`) |
| 10 us dropout, new phase and timing | loss within 2,048 symbols, warm relock within 20,000 | 7 MBd and 5.36 MBd 256-QAM: loss after 0 and 17 symbols, LOCKED again after 2,394 and 2,377 through WARM. 1 MBd 64-QAM: out of lock before the dropout | `make test` (`dropout_ci`, group known) |
| 90-degree phase jump, 16 and 256-QAM | reported with its direction | 0 of 16 jumps detected with their direction (one with the wrong one), no false alarm in 99,732 locked symbols | `make test` (`phase_jump_ci`, group known) |
| Output beats against the bit-exact model | every beat of every channel | every beat of every CI test and of every known test matches | `make test` |
| Setup slack at 2083 ps, ASAP7 slow corner | no negative slack | -163.2 ps worst (band-edge square of the gain control), -3,067 ps total, 466,346 cells | `make synth` |
| Issue spacing and context isolation | proved | proved unbounded at 2 and 3 channels | `make formal` |
| Line and branch coverage of `rtl/` | 90% and every cover point | 99.5% of lines (1,171 of 1,177), 95.9% of branches (765 of 798), every cover point hit | `make coverage` |
| Mutant table, 30 rows | every fault caught, at most two waived | 27 caught, 1 proved equivalent, 2 waived | `make mutants` |
| Simulation speed | | 16,900 to 18,400 cycles/s for one test, four tests at a time on an 8-core host | `make test` |

The area of each unit is given below, from `make synth-area`, which keeps the
units apart and so totals more than the flat run of `make synth`. The
context store includes the RAM macros.

| Unit | Cells | Area (um^2) |
| --- | ---: | ---: |
| tqm_ctx | 77,743 | 40,482 |
| tqm_eq | 160,085 | 23,816 |
| tqm_car | 69,578 | 10,427 |
| tqm_tim | 60,415 | 9,349 |
| tqm_reg | 55,358 | 7,760 |
| tqm_car_mix | 22,538 | 3,000 |
| tqm_agc | 17,167 | 2,463 |
| tqm_sup | 6,230 | 1,028 |
| tqm_slc | 4,863 | 695 |
| top level | 7,372 | 1,090 |
| total | 481,349 | 100,110 |

## Known Issues

Each entry gives the issue and its reason. None of them fails CI. The tests
of group known in `dv/harness/tests.txt` run in CI and record their verdict
without failing it.

- The clock is missed. `make synth` reports -163.2 ps of worst setup slack at
  2083 ps after two passes of pipelining on the recovery engine, whose best
  run reached -153.0 ps. The 20 worst endpoints are the 17-bit band-edge
  squares of the gain control and a normalisation stage of the frequency
  detector. A run that listed every failing endpoint also showed the carrier
  loop gain sums, the offload product and the write data of the gain-control
  context RAM. Several of these nets drive 28 to 30 loads, and synthesis
  leaves that buffering to layout.
- The phase-jump correlator misses most jumps. A 90-degree step passes the
  matched filter and FFE as an error doublet of about two symbols, which the
  16-symbol correlator does not match (`phase_jump_ci`).
- The cross constellations (32 and 128-QAM) have no usable frequency
  detector, because their fourth-power line is weaker than its own
  self-noise, so their pull-in rests on the carrier loop alone and is not
  measured.
- 256-QAM at 7 MBd at -5% and -2.5% of Rs does not lock within 110,000
  symbols, and 256-QAM at 1 MBd at +18% not within 420,000 (model,
  `make model-long`). In CI, `pullin_ci` leaves 256-QAM at -2% unlocked within
  its run.
- Under 100 kHz peak-to-peak residual FM a 1 MBd channel never leaves
  ACQUIRE, because the frequency aid is first order and lags the FM ramp by
  about 0.04 cycles per symbol (`fm_ci`, `fm100k_1mbd`).
- With the CableLabs 2 echo and the sweep on, the 256-QAM channels do not
  lock and the 64-QAM channels lock after 19,592 and 30,885 symbols
  (`echo_sweep_ci`).
- A +10 dB level step while LOCKED, and 6% hum at 1 MBd, can take a channel
  out of lock (`level_step_ci`, `hum_ci`). In `dropout_ci` the 1 MBd 64-QAM
  channel is out of lock when the dropout comes. In the long `dropout` case
  the 256-QAM 7 MBd channel fails its WARM attempt and relocks through COLD,
  5,842 symbols after the dropout (model).
- Impulse detection uses the on-time interpolant only, not the larger of the
  mid and on-time powers.
- Of `make test-top-long`, only `mer256` was run on the design. The SER cases
  at Fs/Rs 20 were not run, and the recovery figures above come from
  `make model-long`.
- The proof of the context store at four channels did not finish within 15
  minutes, so only two and three channels are proved.
- The timing and equalizer units carry their delay lines through about
  13,000 flops between context read and write.
- Twelve files keep hand-aligned tables that Verible's formatter flattens.
  Lint checks that they parse, and `dv/lint/verible_keep.txt` lists them.
- Two surviving mutants are waived with their reasons in
  `dv/mutants/waivers.tsv`, and one is proved equivalent
  (`dv/mutants/equivalent.tsv`). The proofs use Yosys's equivalence passes
  directly, because the partitioned runs of eqy did not finish.
- `make pnr`, the equivalence check of a netlist and gate-level simulation
  have not been run.
