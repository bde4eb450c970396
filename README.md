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
| Digital AGC after the matched filter, impulse and signal-loss detection ahead of it | built |
| 16-tap T/2 FFE and 24-tap DFE on 24 shared complex MAC lanes, CMA then LMS, saturating coefficients, live and saved rows | built |
| Decision-directed carrier loop with a reduced-constellation detector for acquisition, 24-bit DCO, frequency offload into the coarse mixer, saved frequency | built |
| Slicer for 16, 32 cross, 64, 128 cross and 256-QAM, 10-bit soft output, MER over 1,024 symbols in dB | built |
| Sequencer OFF, ACQUIRE, TRACK, LOCKED | built |
| Output queues with drop counting and the DROP flag | built |
| APB4 registers with shadow configuration, counters, snapshot of taps and soft symbols, one interrupt | built |
| Build options without the cross slicer and without the snapshot | built |
| Frequency detector, sweep, warm and cold reacquisition, divergence, phase-jump report | not in the build, see Known Issues |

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

It runs lint (Verilator `-Wall` and slang on the three builds), the unit and
top-level tests, the synthesis elaboration check, the proofs of the context
store, line and branch coverage with the test plan's cover points, and the
mutant table. `.ci/run` installs what these need and calls it. `make synth`
synthesizes the full design, and `make test-top-long` runs the long MER and
SER measurements. Both stay outside CI because of their run time.

## Measured Results

The table gives each figure with the requirement it answers and the make
target that measured it. The floating-point receiver is `dv/stim/tqm_float_rx.py`
on the same case.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MER, 256-QAM, 31.4 dB Es/N0, 7 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.15 dB) | 31.11 dB (MER register), 30.88 dB (soft outputs) over 5,000 locked symbols | `make test` (`mer256_ci`) |
| MER, 256-QAM, 31.4 dB, 1 MBd at 20 Msps | within 0.5 dB of the floating-point receiver (31.22 dB) | not measured on the design (see Known Issues) | `make test-top-long` (`mer256`) |
| SER on AWGN, Fs/Rs 2.86, 16 channels each | agrees with theory | 16-QAM 1.41e-3, 32-QAM 1.34e-3, 64-QAM 1.40e-3, 128-QAM 1.39e-3, 256-QAM 2.26e-3, each inside the 99% band of theory with at most 1 dB of implementation loss | `make test` (`ser16_ci` to `ser256_ci`) |
| SER on AWGN, Fs/Rs 20 | agrees with theory | not measured on the design (see Known Issues) | `make test-top-long` |
| Output beats against the bit-exact model | every beat of every channel | every beat of every CI test matches | `make test` |
| Setup slack at 2083 ps, ASAP7 slow corner | no negative slack | -118.7 ps worst, 12 failing endpoints, 408,902 cells | `make synth` |
| Issue spacing and context isolation | proved | proved unbounded at 2 and 3 channels | `make formal` |
| Line and branch coverage of `rtl/` | 90% and every cover point | 99.4% of lines, 95.7% of branches, every cover point hit | `make coverage` |
| Mutant table, 30 rows | every fault caught, at most two waived | 27 caught, 1 proved equivalent, 2 waived | `make mutants` |
| Simulation speed | | 17,000 to 28,500 cycles/s for one test on a shared 8-core host | `make test` |

## Known Issues

Each entry gives the issue and its reason. None of them fails CI.

- The clock is missed. `make synth` reports -118.7 ps of worst setup slack at
  2083 ps. The 12 failing endpoints are the carrier loop integrator add, the
  squares of the gain control and the derotator products. No path ending in
  the equalizer, timing, slicer or context units fails.
- The MER of the 1 MBd channel of `mer256` misses the 0.5 dB target. The model,
  which matches the design bit for bit, gives 30.50 dB against 31.22 dB of the
  floating-point receiver. The 7 MBd channel gives 31.04 dB against 31.15 dB.
- `make test-top-long` (the 60,000-symbol MER case and the SER cases at
  Fs/Rs 20) was not run to completion on the design, because each run takes
  over 25 minutes on a loaded host.
- The recovery machinery is not in the engine: the frequency detector, the
  sweep, WARM and COLD reacquisition, divergence detection, the phase-jump
  report, the maximum freeze length with reseeding, the band-edge check and the
  DCO coast during a freeze. The frequency detector, sweep and phase-jump
  blocks exist in `rtl/car` with their own testbench but are not instantiated.
  The pull-in, residual FM and dropout targets are therefore not met and not
  measured. `doc/datapath/recovery.rst` specifies the work and
  `doc/verification.rst` lists its planned tests.
- ACQUIRE keeps the DFE off, so an echo longer than the FFE span (CableLabs 2
  at 7 MBd) cannot reach the hand-over level, and a 10 us dropout at 1 MBd is
  too short for the signal-loss flag. Both wait for the recovery sequencer.
- At 128-QAM acquisition is slow: 7 of 16 channels of `ser128_ci` lock within
  8,000 symbols.
- The proof of the context store at four channels did not finish within 15
  minutes, so only two and three channels are proved.
- Two surviving mutants are waived with their reasons in
  `dv/mutants/waivers.tsv`, and one is proved equivalent
  (`dv/mutants/equivalent.tsv`). The proofs use Yosys's equivalence passes
  directly, because the partitioned runs of eqy did not finish.
- The AGC and the sequencer have no testbench of their own. They are checked
  by the bit-exact scoreboard of the top-level tests only.
- `make pnr`, the equivalence check of a netlist and gate-level simulation
  have not been run.
