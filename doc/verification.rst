==========================
Tanzanite-QAM Verification
==========================

1 Verification Environment
==========================

Every top-level test starts from a case folder. A case file in
``dv/tests/cases/`` describes up to 16 channels, and the stimulus generator
``dv/stim/tqm_stim.py`` turns it into 12-bit sample files and the list of
transmitted symbols. The testbench hands the samples to the design, and the
floating-point receiver ``dv/stim/tqm_float_rx.py`` demodulates the same files
to give the MER reference. ``dv/stim/tqm_theory.py`` gives the symbol error rate
on AWGN that the measured rates are checked against.

2 Stimulus
==========

2.1 Channel Model
-----------------

Each channel is generated at 8 samples per symbol of its actual symbol rate,
which includes the ppm offset. The steps are applied in the order below.

1. Symbols are drawn uniformly from the constellation and shaped by a
   root-raised-cosine filter of unit energy that spans 32 symbols each side.
2. Echoes are applied as windowed-sinc fractional delays. The main path
   (0 ns, 0 dB) is always present.
3. AM hum multiplies the signal by 1 + m w(t), where w is a sine, triangle or
   square wave at 120 Hz with a random start phase and m is the depth.
4. Dropouts blank the signal, but not the noise.
5. AWGN is added.
6. Impulse bursts add complex Gaussian noise whose power, after the channelizer
   filter, is the given level above the signal power.
7. Level steps scale everything from their symbol on.
8. The carrier is applied: a random start phase, the carrier offset, residual
   FM, the listed phase jumps, and a random phase step at the end of every
   dropout.
9. The channelizer filter band-limits signal, noise and impairments.
10. A 16-tap Kaiser-windowed sinc interpolator with 1,024 phases resamples
    the result to Fs. The symbol timing jumps by a random fraction of a
    symbol at the end of every dropout.
11. The samples are scaled to the input level, rounded, and clipped to 12 bits.

Es/N0 is referred to the received symbol energy, echoes included, so a channel
without impairments shows Es/N0 as the MER of an ideal matched filter. The
input level is the RMS of the complex signal relative to a full scale of 2,048,
and -12 dBFS leaves the peaks of every constellation unclipped. Residual FM is
sinusoidal at 120 Hz, and its deviation is given peak to peak. Events placed at
a symbol index take effect when that symbol's pulse peak passes.

The channelizer filter is a Kaiser low-pass with 90 dB of stopband attenuation,
centred on the nominal channel. Its passband edge is (1 + alpha) Rs / 2 plus
the carrier offset and half the FM deviation. Its stopband edge is 0.25 Rs
beyond, but never above Fs minus the passband edge, so resampling folds no
noise into the occupied band. A case whose carrier offset leaves no room for
this filter below Fs is rejected.

The echo presets are the cable channel models of Section 3.8.5 of
"Performance of a 256-QAM Demodulator/Equalizer in a Cable Environment"
(CableLabs 1 to 3, the strong reflection and the microreflection ensemble).
The paper gives no echo phase, so every preset echo has phase 0. They are
listed in the table below, with the main path left out.

.. list-table:: Echo presets
   :header-rows: 1

   * - Preset
     - Echoes (delay ns, power dB)
   * - ``cablelabs1``
     - (300, -18)
   * - ``cablelabs2``
     - (2500, -20)
   * - ``cablelabs3``
     - (600, -20)
   * - ``strong_reflection``
     - (600, -13)
   * - ``micro_ensemble``
     - (-200, -19), (80, -22), (150, -17), (300, -22), (600, -19)

2.2 Case Files
--------------

A case file is TOML. It holds ``seed``, an optional ``name`` (the file name by
default), a ``channel`` array with one inline table per channel, and an optional
``[defaults]`` table whose keys apply to every channel unless the channel sets
them. The channel keys are listed in the table below. Unknown keys are an
error. Each channel draws from its own generator, seeded by the case seed and
the channel index, so adding a channel never changes the others.

.. list-table:: Channel keys
   :header-rows: 1

   * - Key
     - Meaning
     - Default
   * - ``index``
     - channel, 0 to 15
     - required
   * - ``qam``
     - 16, 32, 64, 128 or 256
     - required
   * - ``rs_hz``
     - nominal symbol rate, 1 to 7 MBd
     - required
   * - ``ppm``
     - symbol rate offset, within ±400
     - 0
   * - ``fs_hz``
     - sample rate, 2.5 Rs to 20 Msps
     - required
   * - ``present_hz``
     - rate at which the testbench presents the samples, at most 20 Msps
     - ``fs_hz``
   * - ``nsym``
     - transmitted symbols
     - required
   * - ``rolloff``
     - root-raised-cosine roll-off
     - 0.12 at 256-QAM, else 0.18
   * - ``esn0_db``
     - Es/N0 of the AWGN
     - no noise
   * - ``carrier_hz``
     - carrier offset
     - 0
   * - ``level_dbfs``
     - input level
     - -12
   * - ``echo_preset``
     - one of the presets above
     - none
   * - ``echoes``
     - further echoes as [delay ns, power dB, phase degrees], phase optional
     - none
   * - ``hum``
     - ``{ shape = "sine" | "triangle" | "square", depth_pct = m }``
     - none
   * - ``fm_pp_hz``
     - residual FM, peak to peak
     - 0
   * - ``fm_phase_deg``
     - phase of the FM frequency deviation when symbol 0 passes, 0 for a
       rising zero crossing (the steepest slope)
     - random
   * - ``impulses``
     - [start symbol, length µs, level dB above the signal]
     - none
   * - ``dropouts``
     - [start symbol, length µs]
     - none
   * - ``phase_jumps``
     - [symbol, degrees]
     - none
   * - ``phase_jump_fraction``
     - part of a symbol after the symbol instant at which each jump falls,
       or ``"random"`` for a uniform draw per jump from a generator of its
       own, so the other draws of the channel do not move. The jump is
       placed on the nearest of the eight model samples per symbol, and the
       fractions drawn are written to ``ch<c>.txt``
     - 0
   * - ``level_steps``
     - [symbol, dB], a gain step of signal, noise and bursts together
     - none

2.3 Output Files
----------------

``python3 dv/stim/tqm_stim.py dv/tests/cases/<case>.toml --out build/stim/<case>``
writes one folder per case. Several case files can be given at once, and each
then goes to ``build/stim/<case>``. The files are listed in the table below. A
channel left out of the case has no files.

.. list-table:: Case folder
   :header-rows: 1

   * - File
     - Contents
   * - ``manifest.txt``
     - first line ``case <name> seed <n>``, then one line per channel, ``#``
       starts a comment
   * - ``ch<c>.iq``
     - little-endian int16 pairs I, Q, every value within -2,048 to 2,047
   * - ``ch<c>.sym``
     - one line ``i q`` per transmitted symbol, odd integers
   * - ``ch<c>.txt``
     - ``key = value`` lines: the channel's settings, the actual symbol rate,
       the filter edges, the number of clipped rails, the measured level and
       ``first_symbol_s``, the time of the first symbol's pulse peak after the
       first sample

A channel line of the manifest has the form below. ``rs_hz`` is the nominal
symbol rate, ``present_hz`` equals ``fs_hz`` unless the case compresses time,
and ``esn0_db`` is ``inf`` for a channel without noise.

::

   channel <c> qam <M> rs_hz <float> fs_hz <float> present_hz <float> nsamples <N> nsym <S> esn0_db <float> iq ch<c>.iq sym ch<c>.sym

2.4 Cases
---------

The cases are listed in the table below. Unless stated, channels run at
Fs = 20 Msps, 256-QAM channels at 31.4 dB Es/N0, and the rates 5.056941 and
5.360537 MBd are the 64-QAM and 256-QAM rates of ITU-T J.83 Annex B.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Channels
     - Symbols per channel
     - Purpose
   * - ``smoke16``
     - 16, every mode, 1 to 7 MBd, Fs/Rs 2.5 to 20, ±400 ppm, 40 dB
     - 2,000
     - all contexts at once
   * - ``mer256``
     - 256-QAM at 7 MBd and at 1 MBd
     - 60,000
     - MER against the floating-point receiver
   * - ``ser_qam<M>_2p86``, ``ser_qam<M>_20``
     - 16, one mode, 7 MBd or 1 MBd, -400 to +400 ppm
     - 20,000
     - AWGN SER near 1e-3, Es/N0 from Table 5
   * - ``pullin5``, ``pullin18``
     - 64- and 256-QAM at 7 and 1 MBd, ±2.5 and ±5 % or ±12 and ±18 % of Rs
     - 110,000 and 420,000
     - carrier pull-in with the sweep on
   * - ``pullin5_all_7n``, ``pullin5_all_7p``, ``pullin5_all_1n``,
       ``pullin5_all_1p``
     - every mode at 7 MBd (``_7``) or 1 MBd (``_1``), at -2.5 and -5 %
       (``n``) or +2.5 and +5 % (``p``) of Rs
     - 110,000
     - carrier pull-in of every mode
   * - ``pullin18_all_7``, ``pullin18_all_1``
     - every mode at 7 or 1 MBd, at -18 and +18 % of Rs
     - 420,000
     - carrier pull-in of every mode at the band edges
   * - ``pullin_cross``
     - 32- and 128-QAM at 7 MBd, 0 to +2 % of Rs
     - 40,000
     - pull-in range of the carrier loop with the sweep off
   * - ``echo_cl2``
     - 256-QAM at 7 and 5.36 MBd, 64-QAM at 5.06 MBd, 35 dB, carrier offsets
     - 40,000
     - CableLabs 2 echo
   * - ``strong_refl``
     - as ``echo_cl2``, one echo at 90 degrees
     - 40,000
     - -13 dB reflection
   * - ``micro_ensemble``
     - as ``echo_cl2``
     - 40,000
     - microreflection ensemble with a precursor
   * - ``hum_sine``, ``hum_triangle``, ``hum_square``
     - 256-QAM at 1 MBd and 7 MBd, depth 5.0, 5.9 and 4.2 %
     - 60,000 and 120,000
     - 120 Hz AM hum
   * - ``fm100k_1mbd``, ``fm100k_7mbd``
     - 256-QAM with 100 kHz peak-to-peak FM, and the same channel without it
     - 60,000 and 120,000
     - MER cost of residual FM
   * - ``impulse``
     - 256-QAM at 7 and 1 MBd, 16-QAM at 25 dB
     - 60,000
     - bursts of 1 and 5 µs at +20 dB and 20 µs at +10 dB from symbol 30,000
   * - ``dropout``
     - 256-QAM at 7 MBd and at 5.36 MBd with 12 % carrier offset, 64-QAM at
       1 MBd
     - 60,000
     - 10 µs dropout
   * - ``phase_jump_p90``, ``phase_jump_m90``
     - 16-QAM at 25 dB, 256-QAM at 5.36 and 1 MBd
     - 60,000
     - nine jumps of +90 or -90 degrees, 5,000 symbols apart from symbol 15,000
   * - ``phase_jump_frac``
     - 16-, 64- and 256-QAM at 5.06 to 6.95 MBd, 64- and 256-QAM at 1 MBd
     - 60,000
     - nine jumps of alternating sign, 5,000 symbols apart from symbol
       15,000, each at a random fraction of a symbol
   * - ``phase_jump_fa31``
     - 16-, 64- and 256-QAM at 7 MBd, 64-QAM at 5.36 MBd, with 100 kHz
       peak-to-peak FM
     - 200,000
     - no jump
   * - ``cable_cl1``, ``cable_cl2``, ``cable_cl3``, ``cable_refl``,
       ``cable_micro``
     - 256-QAM and 64-QAM at 7 MBd and at 1 MBd (Fs/Rs 2.86, presented at
       20 Msps), all at 31.4 dB and without carrier offset
     - 60,000
     - one echo preset each (``cablelabs1``, ``cablelabs2``, ``cablelabs3``,
       ``strong_reflection``, ``micro_ensemble``)
   * - ``refl_lock``
     - 16-QAM at 24 dB and 64-QAM at 26 dB, 1 to 7 MBd (the 1 MBd channels at
       Fs/Rs 4 and 2.86, presented at 20 Msps), without carrier offset
     - 16,000
     - a 600 ns echo at -13 dB and 90, 120, 240 or 270 degrees, true lock
       through the band-edge check
   * - ``refl_lock1``
     - 16-QAM at 1 MBd, Fs/Rs 4 presented at 20 Msps, 24 dB, without
       carrier offset
     - 10,000
     - the same echo at +90 degrees
   * - ``short_echo``
     - 16-QAM at 7 MBd and 24 dB, without carrier offset
     - 20,000
     - an echo of half a symbol (71 ns) at -8 dB and ±90 degrees or at
       -10 dB and +90 degrees, two channels each
   * - ``band_low``
     - 16-QAM at 7 MBd, 25 dB and roll-off 0.25, at ±14 and ±15 % of Rs
       (quarter-turn locks with the offload off) and at 0 and ±10 %, each at
       -33 and -40 dBFS
     - 40,000
     - band-edge check near the lowest level that the gain control takes

The bursts of the ``impulse`` case clip the input, as a real converter would,
and the clipped rails are counted in ``ch<c>.txt``.

2.5 Generation Time
-------------------

The time to generate the cases on one core of the development machine is
given in the table below.

.. list-table:: Generation time
   :header-rows: 1

   * - Cases
     - Time
   * - ``smoke16``, ``mer256`` and the ten SER cases (used in CI)
     - 43 s
   * - the twelve impairment cases
     - 22 s
   * - each of the four ``pullin5_all`` cases
     - 6 to 15 s
   * - each of the two ``pullin18_all`` cases
     - 75 to 88 s

3 Floating-Point Receiver
=========================

3.1 Structure
-------------

The floating-point receiver follows the signal path of the design. A coarse
mixer removes the carrier offset given in ``ch<c>.txt`` (``--no-carrier``
leaves it in). A cubic Lagrange Farrow interpolator, stepped by a timing NCO
by Fs/(2 Rs) input samples, produces two samples per symbol. A 24-tap T/2
root-raised-cosine matched filter follows, and a Gardner detector on its output
drives a PI timing loop. An AGC scales the matched-filter output to unit
power. A 16-tap T/2 FFE, a derotator and a 24-tap DFE form the soft symbol.
The settings are listed in the table below.

.. list-table:: Receiver settings
   :header-rows: 1

   * - Setting
     - Value
   * - FFE main tap, DFE limit and DFE CMA step
     - presets of the equalizer chapter
   * - Timing loop
     - Kp 4e-3, Ki 4e-6 (symbols per unit error), halved and quartered at LMS
       start
   * - AGC step
     - 2e-4
   * - CMA
     - symbols 0 to 11,999, step 1e-3 quartered from symbol 4,096, on the
       equalizer output before derotation
   * - Carrier loop
     - from symbol 3,000, decision directed on Im(y conj(a)) / \|a\|²,
       proportional gain 0.02
   * - LMS
     - from symbol 12,000, FFE step 2e-3, DFE step 1e-3, both quartered at
       symbol 15,000
   * - Warm-up excluded from MER and SER
     - 15,000 symbols

The carrier loop starts at the phase given by the fourth power of the CMA
output. Because the known carrier offset is removed ahead of the interpolator,
the loop has no integrator. With one, the loop wandered off at 256-QAM in two
of 16 channels when LMS took over from CMA. The 24-tap matched filter leaves
-34 dB of intersymbol interference at a roll-off of 0.12, which the FFE mostly
removes. Without noise the receiver reaches an MER of 42 to 47 dB.

With ``--acquire`` the carrier is found from a cold start under the lock
sequencer. ``--fd`` selects its frequency detector: ``pair`` correlates
consecutive outer symbols, ``gap`` pairs each outer symbol with the last one
up to ``--fd-gap`` symbols back, and ``fixed`` runs the fixed-point rules of
the Frequency Detector section of the recovery chapter, taken from
``dv/stim/tqm_fd_fixed.py``. ``--aid-shift`` sets the aid shift of each
constellation, and ``--rate-shift`` and ``--track-rate-shift`` add a
frequency-rate term to the aid, which feeds the coarse mixer. The rate term
is a study option and is not part of the specification. ``--no-sweep`` holds
the sweep at position 0 without dwell expiry, and ``--no-offload`` keeps the
loop frequency out of the coarse mixer, as the band-edge tests program the
design. At every lock decision the receiver prints the angle of the
band-edge correlation over pi, the fine frequency in cycles per symbol and
the size of the correlation against the long power average.

3.2 Measurements
----------------

MER is measured from the soft symbols and their decisions over 1,024-symbol
windows after the warm-up. The mean MER averages the error power of all
windows. For the symbol error rate, the decisions are aligned with
``ch<c>.sym`` by correlation, which gives the lag and, from the phase of the
peak, the quarter turn. The errors of all channels of one mode and Es/N0 are
added, and a two-sided 99 % Clopper-Pearson interval of the rate must meet the
theoretical rate between Es/N0 and Es/N0 less an allowance of 0.5 dB for
adaptation noise.

``tqm_theory.py`` gives the exact SER on AWGN. Square constellations use the
closed form. For the 32 and 128 cross constellations, the Gaussian is
integrated numerically over the Voronoi cell of each point, so no union bound
is involved. The Es/N0 at which the SER is 1e-3, used by the SER cases, is
given in the table below.

.. list-table:: Es/N0 at SER 1e-3
   :header-rows: 1

   * - Mode
     - Exact Es/N0 (dB)
     - Case Es/N0 (dB)
   * - 16-QAM
     - 17.63
     - 17.6
   * - 32-QAM cross
     - 20.69
     - 20.7
   * - 64-QAM
     - 23.97
     - 24.0
   * - 128-QAM cross
     - 26.90
     - 26.9
   * - 256-QAM
     - 30.08
     - 30.1

3.3 Results
-----------

The floating-point receiver gave the results in the table below. Each SER row
adds the 16 channels of its case.

.. list-table:: Floating-point receiver results
   :header-rows: 1

   * - Case
     - Fs/Rs
     - Es/N0 (dB)
     - MER (dB)
     - Errors / symbols
     - SER
     - Theory
   * - ``mer256`` channel 0
     - 2.86
     - 31.4
     - 30.94
     - 9 / 45,005
     - 2.0e-4
     - 1.05e-4
   * - ``mer256`` channel 1
     - 20
     - 31.4
     - 30.99
     - 11 / 45,007
     - 2.4e-4
     - 1.05e-4
   * - ``ser_qam16_2p86``
     - 2.86
     - 17.6
     -
     - 88 / 80,079
     - 1.10e-3
     - 1.04e-3
   * - ``ser_qam16_20``
     - 20
     - 17.6
     -
     - 159 / 128,112
     - 1.24e-3
     - 1.04e-3
   * - ``ser_qam32_2p86``
     - 2.86
     - 20.7
     -
     - 110 / 80,080
     - 1.37e-3
     - 0.99e-3
   * - ``ser_qam32_20``
     - 20
     - 20.7
     -
     - 166 / 128,112
     - 1.30e-3
     - 0.99e-3
   * - ``ser_qam64_2p86``
     - 2.86
     - 24.0
     -
     - 102 / 80,078
     - 1.27e-3
     - 0.95e-3
   * - ``ser_qam64_20``
     - 20
     - 24.0
     -
     - 139 / 128,112
     - 1.08e-3
     - 0.95e-3
   * - ``ser_qam128_2p86``
     - 2.86
     - 26.9
     -
     - 101 / 80,080
     - 1.26e-3
     - 0.99e-3
   * - ``ser_qam128_20``
     - 20
     - 26.9
     -
     - 185 / 128,112
     - 1.44e-3
     - 0.99e-3
   * - ``ser_qam256_2p86``
     - 2.86
     - 30.1
     -
     - 145 / 80,078
     - 1.81e-3
     - 0.98e-3
   * - ``ser_qam256_20``
     - 20
     - 30.1
     -
     - 178 / 128,112
     - 1.39e-3
     - 0.98e-3

All SER rows agree with theory within the 0.5 dB allowance. The measured rates
lie up to 0.3 dB from theory, which is the adaptation noise of the equalizer
and the timing jitter of the Gardner loop, except 256-QAM at Fs/Rs 2.86, whose
rate lies 0.43 dB from theory because main tap 10 leaves fewer FFE taps ahead
of the main path than main tap 12. The rows at Fs/Rs 2.86 and the ``mer256``
rows were measured with the presets of the equalizer chapter, by running
``tqm_float_rx.py`` on the case folders that ``make top-ser16_ci`` and its
companions write. The rows at Fs/Rs 20 are from the
earlier main tap of 12 with the blind DFE at rest and have not been rerun.

Of the impairment cases the receiver was run on the echo cases only, with a
warm-up of 20,000 symbols as ``tqm_report.py`` runs it. The MER of each
channel over the remaining 40,000 symbols is given in the table below.

.. list-table:: Floating-point receiver MER on the echo cases (dB)
   :header-rows: 1

   * - Case
     - 256-QAM, 7 MBd
     - 64-QAM, 7 MBd
     - 256-QAM, 1 MBd
     - 64-QAM, 1 MBd
   * - ``cable_cl1``
     - 30.80
     - 31.00
     - 30.96
     - 31.22
   * - ``cable_cl2``
     - 23.18
     - 31.07
     - 30.90
     - 31.08
   * - ``cable_cl3``
     - 23.30
     - 31.08
     - 30.88
     - 31.15
   * - ``cable_refl``
     - 22.31
     - 30.79
     - 30.72
     - 31.09
   * - ``cable_micro``
     - 23.08
     - 30.22
     - 30.97
     - 31.20

The receiver converges on every channel but 256-QAM at 7 MBd under
CableLabs 2, CableLabs 3, the reflection and the micro-reflection. There
main tap 10 leaves 2.5 symbols of FFE behind the main path, and the blind
DFE at DFE_CMA_SHIFT 16 does not learn the longer echoes within the 12,000
CMA symbols. On those four channels the receiver's MER is no reference, and
a design MER within 0.5 dB of it says nothing about the design.

4 Reference Model and Harness
=============================

The top-level tests compare every output beat of ``tqm_top`` with a bit-exact
model of one channel. The model is written from the Datapath Specification,
the Context Unit chapter and the Interface Specification alone. The harness
runs the design in Verilator, drives its three ports and checks each
channel's beats in order against the model.

4.1 Channel Model
-----------------

The model in ``dv/model`` takes one channel's input samples in order and its
configuration words, and it returns the channel's output beats in order. No
clock or schedule enters it, because a channel's output depends only on its
own samples and configuration. The operators of the conventions section are
defined once in ``tqm_ops.h`` on 64-bit integers, with 128-bit forms for the
wide sums.

The model has one class per unit chapter, as listed below.

================  ===============  ============================================
Class             File             Chapter
================  ===============  ============================================
``Timing``        ``tqm_tim``      interpolator, matched filter, timing loop
``Mixer``         ``tqm_car``      coarse mixer
``Carrier``       ``tqm_car``      offload, fine derotator, carrier loop
``Agc``           ``tqm_agc``      gain, power detector, freeze gate
``Equalizer``     ``tqm_eq``       FFE, DFE, CMA error, tap energy
``Slicer``        ``tqm_slc``      decision, soft output, MER window
``Sequencer``     ``tqm_sup``      states, next modes, beat flags
``Channel``       ``tqm_channel``  sample buffer, slot descriptor, restart
================  ===============  ============================================

``Channel`` keeps the unconsumed samples from the read base on and issues a
symbol whenever the buffer holds the need that the timing unit reported, as
the scheduler does. A restart empties the buffer, loads the need from the new
step and clears the context flag, so the next symbol carries ``init``. The
model also keeps the status words and counters of the sequencer.

4.2 Register Programming
------------------------

The harness computes every configuration word in ``tqm_program.cpp`` and
hands the same words to the design and to the model. The values are listed
below.

===============  ==============================================================
Field            Value
===============  ==============================================================
QAM              code of the case's constellation
MF_BANK          bank nearest to the case's roll-off
MAIN_TAP         preset of the equalizer chapter for the case's
                 constellation and rate
DFE_LIMIT        32
DFE_CMA_SHIFT    preset of the equalizer chapter
TIM_STEP         round(Fs / (2 Rs) 2^24)
RATE_RATIO       round(Rs / Fs 2^16)
TIM_GAIN         kp = round(log2(Es Kf / s)) + 3, ki = kp + 8,
                 kp_lock = kp + 2, ki_lock = kp_lock + 8
CAR_GAIN         preset for w_n T = 0.015
ADAPT            equalizer step presets, AGC_SHIFT 10,
                 OFFLOAD_SHIFT 10
LOCK_MER         default lock and save MER
LOCK_ERR         default acquisition and loss levels
TIMEOUT          32
FREEZE           IMP_SHIFT 3, MAX_LEN at its reset value, HANGOVER 48
SWEEP            0
===============  ==============================================================

MAIN_TAP, DFE_LIMIT and DFE_CMA_SHIFT follow the Step-Size Presets of the
equalizer chapter, with 2.5 MBd as the rate that separates the two rows of a
constellation.

4.3 Harness
-----------

The harness in ``dv/harness`` builds ``tqm_top`` from ``rtl/tqm.f``,
``rtl/tqm_nocross.f`` or ``rtl/tqm_nosnap.f`` with the macro models of
``rtl/common/macros/macros.f``, with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``. Every run starts with ``+verilator+rand+reset+2``. Its
parts are listed below.

================  ============================================================
Part              Function
================  ============================================================
APB driver        blocking APB4 accesses with random ``pprot`` and random
                  idle bus values
input driver      sample k of channel c in cycle round(k 480e6 / present_hz)
                  plus a random phase per channel, one beat per cycle,
                  collisions queued in order, never stalled
output monitor    ready always, at random with a given probability, or with
                  long stalls, and a check that a beat not taken is held
scoreboard        every beat of every channel against the model, bit for bit
                  and in order
watchdog          failure when a channel whose next beat has all its samples
                  presented delivers nothing for 20,000 cycles of ready output
status check      status words and counters of every channel at the end,
                  against the model
================  ============================================================

A beat with DROP set follows one or more dropped symbols. The scoreboard
skips to the first later model beat that equals it, and at the end the sum of
the skipped beats must equal the channel's DROPS counter. Symbols dropped at
the end of a stream are followed by no beat, so they are accepted only when
DROPS accounts for exactly the missing beats. OVERFLOWS must read zero,
because the model keeps every sample.

Each run starts with a reset of random length, with random input and ready
values, and every port must stay inactive in every cycle in reset, the first
included. In the last cycle of reset (the one that ends at the first edge with
``rst_n`` high) no output may be high, and a beat offered there must not be
taken. In the first cycle after reset the harness sets up an APB read of ID,
presents an input beat for a disabled channel and holds the output ready.
``s_axis_tready`` and ``pready`` must be high, the beat must be taken, the
output must be idle, and the read must complete in the next cycle. The reset
in mid-traffic of ``reset_mid`` instead starts the read so that its access
phase meets the last cycle of reset, and the read must then complete after one
wait state. DIS_COUNT must read 1 afterwards, and every shadow word must read
the reset value of the Interface Specification. The channels are configured
through the shadow words, which are read back. Writes of unsupported QAM
codes, with a partial strobe, to ID, to an unmapped address and to the
snapshot window must end with ``pslverr`` and change nothing. The channels are
then enabled, and each channel's first sample follows the clearing of
CH_RESTART.

The directed tests run under ``--scenario NAME`` and drive the APB port from
a script. A restart, an enable or a reconfiguration in mid-traffic starts a
new segment of the channel's beats. The harness logs the cycle in which every
sample was accepted. The ports do not show the restart cycle, so the input of
a running channel is held from before the request until RESTART_PENDING reads
clear and at least 128 cycles have passed since the request. No sample
arrives while the restart can run, and the first sample after the hold is the
first one kept. The extra wait is needed because a read right after a
CH_RESTART write can still show RESTART_PENDING clear, the request reaching
the pending flag one cycle later than a write reaches an ordinary register.
The cases that feed samples across the restart on purpose (Section 4.4) take
as candidates the samples accepted from four cycles before the request to the
end of the poll, and the first one after it. At the end of the run each
segment is matched against a model run from every candidate sample and every
candidate configuration. The beats of a segment that a later restart cuts
short must be a prefix of the model's beats followed by the FIRST beat of the
next segment, and the last segment must be complete. For the output
backpressure test, ``--ready-end`` holds the output ready from a given cycle,
and ``--expect-drops`` requires at least one dropped symbol, the OUT_DROP
cause and no DROP beat later than 4,000 cycles after the end of the
backpressure.

``--drop-clears N`` writes the OUT_DROP bit of IRQ_STATUS N times, spread
evenly from the start of traffic to the ``--ready-end`` cycle, while symbols
are being dropped. After each write the DROPS counters of all channels are
summed twice and IRQ_STATUS is read. When the second sum is larger, a symbol
was dropped after the write, and OUT_DROP must read set. At least half of the
writes must be decided in this way. Once the traffic has drained, one more
W1C of OUT_DROP must clear that bit and leave every other cause as it was.

On a mismatch the harness prints the test, the seed, the channel, the beat
index and the expected and actual fields. ``--keep-going`` reports the first
mismatch of every channel instead of stopping, ``--probe C`` compares the
status words of channel C in flight with the model's symbol by symbol, and
``--set W=V`` and ``--offload-shift N`` override configuration words on both
sides. ``--channel C`` keeps only the listed channels of a case, and
``--samples N`` cuts every channel to its first N samples.

The simulators are built with one thread at -O2, and with coverage unless
``COVER=0`` is given (Section 5.1). ``make test-top`` first builds the
simulators and the stimulus of its tests one at a time, and then runs
``TOP_TEST_JOBS`` tests at once (4 by default, one per core in ``make ci``),
each on one thread. ``make test-top-long`` runs its tests in the same way, on
builds without coverage. ``TOP_THREADS=N`` builds simulators with N threads
in a folder of their own.

The following table gives the speed of ``smoke16`` (seed 1, 644,268 cycles,
``make top-smoke16``) for each way of building the simulator. The runs of a
row alternated with runs of the default build on an 8-core host that carried
a load of 8 to 14 from other jobs.

================================  =================  ==============
Build                             Cycles per second  Processor time
================================  =================  ==============
one thread, -O2 (default)         22,700 to 24,500   26 to 28 s
one thread, -O3, fast X values    as the default     as the default
one thread, profile-guided        25,400 to 26,300   24 to 25 s
two threads                       30,300 to 34,900   37 to 42 s
four threads                      below 1,100        \-
================================  =================  ==============

On ``ser256_ci`` (seed 26, 550,399 cycles) the default build ran at 15,300
cycles per second and the two-thread build at 20,800. Two threads shorten one
run by about a third but cost 30 to 40% more processor time, so a set of tests finishes sooner with one thread per test and several
tests at once. Four threads on the loaded host had not finished after 10
minutes, because every thread waits whenever another one is descheduled. The
profile-guided build needs a second build and a training run, which cost more
than its gain of under 10% saves. The harness itself takes about 1% of a run.

``make ci`` prints the time of each of its steps, and Section 7.3 gives
them.

4.4 Tests
---------

``dv/harness/tests.txt`` lists the tests, and ``make test-top`` runs those of
groups ``ci`` and ``known``. Each prints PASS or FAIL, as listed below.

=============  ============  ==================================================
Test           Build         Content
=============  ============  ==================================================
smoke16        default       16 channels of every mode and rate, output ready
                             with probability 0.6 and 3,000-cycle stalls
reset_mid      default       reset in mid-traffic, then a fresh configuration
                             with the channels moved by 5
nocross        no cross      the square channels of ``smoke16``
nosnap         no snapshot   ``smoke16`` with output ready with probability
                             0.12, so that symbols are dropped
mer256_ci      default       channel 0 of ``mer256`` (7 MBd, Fs/Rs 2.86) over
                             10,000 symbols, MER after 5,000 beats
ser16_ci to    default       the 7 MBd SER case of each constellation, 8,000
ser256_ci                    symbols on 16 channels, SER after 4,000 beats
mer_cl1_ci to  default       the echo cases ``cable_cl1`` to ``cable_micro``
mer_micro_ci                 over 30,000 symbols, MER after 16,384 beats,
                             each channel LOCKED within the bound of its
                             constellation (Section 4.5)
regs           default,      reset value of every word of the map, unmapped
               no cross      reads and the read of IRQ_SET, write and read-back
                             of every configuration word, every refused write,
                             and 60,000 cycles of traffic after which the
                             reports of absent events must read zero
meet           default       each case of requests that meet, on ``meet``
reconfig       default       channel 6 of ``full_rate16`` moved to 5 MBd and
                             another constellation while 15 channels run
backpressure   default       ``full_rate16`` with output ready with probability
                             0.08 and 12,000-cycle stalls until cycle 150,000,
                             and 64 W1C writes of OUT_DROP under the drops
disable        default       channel 10 of ``full_rate16`` disabled for 30,000
                             cycles and enabled again
snapshot       default       capture of channel 2 of ``meet``
``snapshot``   no snapshot   zero reads in the build without the snapshot port
``_nosnap``
``snap_``      default       16 captures of channel 11 of ``meet``, each with
``status``                   SNAP_STATUS read back to back from START to DONE
irq            default       LOCK, OUT_DROP, IN_OVERFLOW, IRQ_SET, W1C and the
                             level of ``irq``
``reset_``     default       11 resets with ``irq`` high, idle and in
``access``                   mid-traffic, with the output ready or stalled,
                             and a write held through the reset
=============  ============  ==================================================

A read of IRQ_SET, which is write-only, must end with ``pslverr`` and read
zero, as an unmapped read does. After the register checks, ``regs`` programs
the presets of ``smoke16`` (the square channels only in the build without the
cross constellations), runs traffic with the output always ready, and checks
the beats against the model. The case holds no impulse, and the sequencer of
the current build reports no reacquisition, divergence or phase jump (its
``ev_warm``, ``ev_cold``, ``ev_diverge`` and ``ev_phase_jump`` are 0), so the
WARM, COLD, DIVERGE, PHASE_JUMP and IMPULSE counters and STICKY bit 4 of every
channel must read zero, as must the REACQUIRE, DIVERGE, PHASE_JUMP and IMPULSE
causes. The model run of each channel must report none of these events either.

The ``meet`` test checks each case as far as the ports show it. A restart
in flight, a shadow write in flight, a disable while a restart is pending and
an enable are checked by the segments. For a shadow write of MODE right after
a restart request, 12 samples arrive one per cycle from the request on, so
that the sample times bound the restart cycle. The segment's MODE must be the
old one when the restart ran at or before the write and the new one when it
ran after. For an idle channel whose samples arrive one per cycle, the first
kept sample gives the restart cycle. A counter event in the cycle of its
clear is checked with samples of a disabled channel arriving every cycle
around a write of DIS_COUNT, whose count must take in every sample accepted
in or after the cycle of the write.
The port cannot tell a lost event in the clear cycle from one more cycle of
counter latency, so this check and the one of a cause set in the cycle of its
W1C are weaker than the rule.

In ``snap_status`` channels 2, 5 and 11 of ``meet`` run, and channel 11 is
captured 16 times. Every read of SNAP_STATUS from START until the capture ends
must show exactly one of BUSY and DONE, the first read BUSY, with a count that
never falls, and the read that shows DONE must show a count of 32. The reads
follow each other without an idle cycle, one every two cycles, so a status
that lasts a single cycle is seen by about half of the captures. The first
read of each capture therefore starts at a random parity.

Every round of ``reset_access`` sets IRQ_ENABLE and IRQ_SET to 0x004, so that
``irq`` is high, and then resets the block. In the stalled rounds the output
ready is held low until a beat is held. It stays low through a reset that
meets a write, and toggles at random in the other resets, as in every reset of
the harness. A held write of IRQ_ENABLE = 0x30F has its setup phase in the
cycle before reset (reset in the access phase) or in the first cycle in reset
(reset in the setup phase). The master ends the access phase at the first
``pready``, in reset or not. In every cycle in reset, the first included, the
four outputs that the Interface Specification names must be low, and they must
also be low in the last cycle of reset. The held write must complete without
``pslverr`` in the first cycle after reset, and IRQ_ENABLE must then read
0x30F. After the other resets IRQ_ENABLE must read 0, and IRQ_STATUS and
``irq`` must be 0 after every round. The rounds are listed below.

=====  =======  =======  =====================================  ======
Round  Traffic  Output   Access                                 Reset
                                                                cycles
=====  =======  =======  =====================================  ======
0      idle     ready    write, reset in the access phase       3
1      idle     ready    write, reset in the setup phase        3
2      idle     ready    read of ID set up in the first cycle   2
                         after reset
3      running  ready    write, reset in the access phase       3
4      running  stalled  write, reset in the access phase       3
5      running  ready    write, reset in the setup phase        1
6      running  stalled  write, reset in the setup phase        2
7      running  stalled  read of ID set up in the first cycle   1
                         after reset
8      running  stalled  read of ID set up in the last cycle    3
                         with ``rst_n`` low
9      running  stalled  write, reset in the access phase       1
10     running  ready    read of ID set up in the last cycle    1
                         with ``rst_n`` low
=====  =======  =======  =====================================  ======

A test run with ``--measure`` is started by ``dv/harness/tqm_report.py``,
which passes the harness output on and then checks the targets. The MER must
lie within 0.5 dB of the floating-point receiver on the same channels, and the
SER of all channels together must agree with theory within 1 dB of
implementation loss at 99 % confidence. Every channel of a measure test must
reach LOCKED within the bound that ``--lock-within`` gives, the lock time
bound of its constellation in the sequencer chapter (8,192 to 16,384
symbols), and a channel that never locks fails the test instead of leaving
the average. The report prints the lock time of each channel
and, for each mode, the implementation loss (the Es/N0 at which theory gives
the measured SER, less the Es/N0 of the case) beside the 1 dB allowance. A missed target is printed as a line
beginning with ``TARGET MISSED`` and fails the test, even when every beat
matched the model. A channel for which the floating-point receiver gives no
MER is printed as a ``FAILURE`` line, because its target cannot be judged.

Group ``known`` holds the CI tests that miss a listed target. They run as
the others. The harness and the report exit with status 3 when every
failure of a run is a missed target, and a test of the group then records
``xfail NAME`` in ``known.txt`` in the test folder. A test of the group that
passes records ``xpass NAME`` there, and neither verdict fails ``make test``.
Every other outcome of a known test (a build error, a mismatch, an error, a
failed assertion, a target that cannot be judged, a crash or a time-out) is
written to the results file and fails ``make test`` as for any other test.
A test is placed in this group only when its scoreboard passes and a target
listed below is missed, never to hide a harness fault. The tests of the
group are listed below with the target that each missed on the design of
this revision. Every one of them matched the model beat for beat.

================  ==============================================================
Test              Target missed
================  ==============================================================
mer_cl1_ci        256-QAM at 7 MBd never locks (Section 4.6)
mer_cl2_ci        256-QAM at 7 MBd never locks
mer_cl3_ci        256-QAM at 7 MBd never locks, and the MER register of 64-QAM
                  at 1 MBd reads 30.56 dB, 0.59 dB below the reference
mer_refl_ci       256-QAM at 7 MBd never locks
mer_micro_ci      256-QAM at 7 MBd never locks
fm_ci             the 1 MBd channel with FM never locks, so its MER pair has
                  no beats
echo_sweep_ci     the 256-QAM channels at +5 % and -5 % never lock. The 64-QAM
                  channels lock after 13,313 and 29,880 symbols
phase_jump_ci     4 of the 8 jumps at 256-QAM are reported (1 and 3 on the two
                  channels), none with a direction. At 16-QAM all 8 are
                  reported, 1 with a direction, which is right. No false alarm
level_step_ci     the two channels stepped once locked leave LOCKED at beat
                  19,030, when the freeze of the step reaches its longest
                  length (1,024 symbols)
hum_ci            the square hum takes the channel out of lock at both rates,
                  at beat 12,959 at 7 MBd and 5,295 at 1 MBd. The MER cost of
                  every sine and triangle hum is at most 0.22 dB
fm_impulse1_ci    neither 1 MBd channel leaves ACQUIRE under the FM
burst_warm_ci     the 64- and 256-QAM channels at 7 MBd fail the warm attempt
                  in which the burst falls and relock through COLD, so COLD
                  reads 1. Both 1 MBd channels relock through WARM
level_step_pm_ci  every channel stepped once locked (+10 and -10 dB, 1 and
                  7 MBd) loses lock after the freeze of the step and relocks
                  through COLD, so LOCK_LOSS reads 1. The channels stepped in
                  acquisition lock after at most 10,241 symbols
================  ==============================================================

The loss of lock after a dropout can be declared a beat or two before the
dropout's own beat, because the gain control sees the blanked samples up to
the span of the matched filter and the FFE ahead of the symbol at the main
tap. The harness therefore reads LOCKED 16 beats before the dropout's beat,
and a loss declared in those beats counts as a negative loss time.

``make test-top-long`` runs ``mer256``, the ten SER cases, the five echo tests
of Section 4.6 and the long recovery tests under the same targets and prints
one table over the measure tests.

4.5 Measurements
----------------

The MER of a channel is taken from the MER register and from the soft
outputs over the LOCKED beats after a settling count. For the symbol error
rate the decisions are aligned with the transmitted symbols by the lag and
quarter turn that match best on the first 256 locked beats.

The figures of the design on the CI cases are given below. Each SER case
runs 16 channels of one constellation at Fs/Rs of 2.86 with 4,000 beats of
settling, and every channel must reach LOCKED within the lock-time bound of
the sequencer chapter. ``ser256_ci`` runs 21,000 symbols per channel so that
its bound of 16,384 symbols fits, ``ser128_ci`` 14,000 so that its latest
lock at 9,217 leaves a measurement, and the others 8,000.

================  ========  =================  ==================  =========  ========
Test              Locked    Latest lock        Errors / symbols    SER        Loss
================  ========  =================  ==================  =========  ========
ser16_ci          16 / 16   3,073              93 / 63,988         1.45e-3    0.24 dB
ser32_ci          16 / 16   4,097              101 / 63,794        1.58e-3    0.34 dB
ser64_ci          16 / 16   5,121              82 / 62,576         1.31e-3    0.22 dB
ser128_ci         16 / 16   9,217              252 / 154,474       1.63e-3    0.35 dB
ser256_ci         16 / 16   12,289             467 / 229,138       2.04e-3    0.52 dB
================  ========  =================  ==================  =========  ========

The loss is the implementation loss against theory, which the SER check
allows up to 1 dB. On ``mer256_ci`` channel 0 (7 MBd) read 30.86 dB in the
MER register and 30.77 dB from the soft outputs over 4,999 beats, against
31.15 dB of the floating-point receiver, so the test meets its target and
runs in group ci.

``make model-long`` runs the long recovery cases on the model alone, with
the sweep on for the pull-in and echo cases and off for ``pullin_cross``. The model matches the design beat for
beat on every CI test, and these cases run for hours on the design, so their
figures in the README come from the model and are marked so.

``make model-burst`` runs ``burst_lead7`` and ``burst_lead1`` on the model
against their twins ``burst_lead7_quiet`` and ``burst_lead1_quiet``, which
hold the same bursts 200 dB down, so both runs agree up to the first symbol
that a burst reaches. For every channel it prints the first beat and the
first held state word that differ, the first frozen symbol, the unfrozen
symbols whose beat the burst reached, and the unfrozen symbols whose
interpolant pair carried a burst part at or above the long power average.
It then runs ``burst_coast7_40`` and ``burst_coast7``, eleven 256-QAM
channels at 7 MBd with a 40 or 100 us burst at 20 dB once locked, and the
long ``impulse`` case, and prints the ERASURE runs of every channel.
``make model-jump`` runs the phase-jump cases on the model and prints, for
each channel, the jumps reported within 64 symbols, the directions given and
right, and every other report with the quarter turn of the decisions before
and after it. ``make jump-study`` replays the phase-jump rule of the
Datapath Specification on traces of the floating-point receiver over the
same cases.

``make model-band`` runs the band-edge cases on the model alone and prints
the lock history of every channel: ``band_edge`` and ``band_low`` with the
offload off, ``refl_lock1``, ``refl_lock``, ``short_echo`` and
``band_edge18``. The target prints the histories and judges none of them.
The tests of Section 5.6 hold the quarter-turn channels and ``band_edge18``
to no LOCKED beat, and the true locks to LOCKED without COLD. At the low
levels of ``band_low`` a quarter-turn channel can stay in ACQUIRE for the
whole run, and such a channel does not exercise the check.

4.6 Echo Channels
-----------------

The echo tests run the cases ``cable_cl1`` to ``cable_micro``, one cable
channel model each, at 256- and 64-QAM and at 7 MBd and 1 MBd. Every channel
must reach LOCKED within the lock time bound of its constellation (16,384
symbols at 256-QAM, 12,288 at 64-QAM), and its MER from the MER register and
from the soft outputs must lie within 0.5 dB of the floating-point receiver
on the same channel. The CI tests ``mer_cl1_ci`` to ``mer_micro_ci`` run the
first 30,000 symbols of each case and measure after 16,384 beats. The long
tests ``mer_cl1`` to ``mer_micro`` run all 60,000 symbols and measure after
20,000 beats, the warm-up of the floating-point receiver.

The results of the CI tests on the design (``make test``) are listed below. Lock is the
first LOCKED beat, and the reference is the floating-point receiver of
Section 3.3.

=============  ===  ====  =====  ======  ========  =========  ==========
Test           Ch   QAM   Rate   Lock    MER reg   MER soft   Reference
=============  ===  ====  =====  ======  ========  =========  ==========
mer_cl1_ci     0    256   7      never   23.71     \-         31.02
mer_cl1_ci     1    64    7      3,073   30.68     30.78      31.00
mer_cl1_ci     2    256   1      5,121   31.04     30.70      30.96
mer_cl1_ci     3    64    1      3,073   31.05     30.95      31.22
mer_cl2_ci     0    256   7      never   23.86     \-         23.15
mer_cl2_ci     1    64    7      3,073   30.86     30.72      31.07
mer_cl2_ci     2    256   1      6,145   30.62     30.60      30.90
mer_cl2_ci     3    64    1      3,073   30.86     30.88      31.08
mer_cl3_ci     0    256   7      never   23.58     \-         22.96
mer_cl3_ci     1    64    7      3,073   30.80     30.74      31.08
mer_cl3_ci     2    256   1      10,241  30.86     30.54      30.88
mer_cl3_ci     3    64    1      4,097   30.56     30.84      31.15
mer_refl_ci    0    256   7      never   22.98     \-         22.59
mer_refl_ci    1    64    7      3,073   30.62     30.55      30.79
mer_refl_ci    2    256   1      7,169   30.50     30.40      30.72
mer_refl_ci    3    64    1      3,073   30.86     30.87      31.09
mer_micro_ci   0    256   7      never   23.77     \-         22.84
mer_micro_ci   1    64    7      3,073   29.88     29.84      30.22
mer_micro_ci   2    256   1      5,121   30.62     30.69      30.97
mer_micro_ci   3    64    1      3,073   31.40     31.01      31.20
=============  ===  ====  =====  ======  ========  =========  ==========

Fifteen of the 20 channels lock within their bounds, every 64-QAM channel
by 4,097 symbols and every 256-QAM channel at 1 MBd by 10,241. The five
256-QAM channels at 7 MBd never lock within the 30,000 symbols of the CI
run, and the floating-point receiver converges on CableLabs 1 alone there.
On the model (``model_run`` of ``harness.mk`` with ``--settle 16384``) over
the whole case, CableLabs 1 locks after 36,865 symbols, CableLabs 2 after
50,177 and CableLabs 3 after 53,249, each after one fall-back to ACQUIRE,
and the reflection and the micro-reflection never. The MER register of
channel 3 of ``mer_cl3_ci`` reads 0.59 dB below the reference, one window at
the end of the run, while its soft MER is 0.31 dB below. Every other locked
channel is within 0.5 dB on both. The five tests are in group known.

With main tap 4 at 256-QAM and 7 MBd the model locks all 20 channels, and
with main tap 8 and DFE_CMA_SHIFT 13 it locks 256-QAM at 7 MBd under
CableLabs 1 to 3. Both miss flat-channel targets, as the Step-Size Presets
section of the equalizer chapter gives. The long tests ``mer_cl1`` to
``mer_micro`` were not rerun with these presets.

5 Test Plan and Coverage
========================

5.1 Coverage Runs
-----------------

The Verilator builds of ``make test`` carry line coverage and the user cover
points, and every Verilator run writes its data to ``coverage.dat`` beside its
log in ``build/test``. ``make coverage`` merges the data of the unit
testbenches of ``UNIT_TBS`` (runs ``vl-ctx`` to ``vl-sup``) and of the
top-level tests of group ``ci``. Within ``make ci`` it takes the data that the
test step has just written (``COV_REUSE=1``), and called alone it makes those
runs first. The runs of the simulator and the known tests are not counted.
``COVER=0`` builds without coverage, into folders of their own, which the
mutant runs and ``make test-top-long`` use.

Toggle coverage is off, and the branch points are those that Verilator adds
with line coverage, which are an ``if`` without ``else`` and both arms of
every conditional operator. The Verilator builds also read
``dv/coverage/tqm_cover.sv``, which binds the cover points into ``tqm_top``
and ``tqm_ctx``. The context store points are bound into ``tqm_ctx``, so the
context unit testbench counts towards them as well. The harness has its own
``main``, so the top-level runs write their data from a ``final`` block
through ``dv/coverage/tqm_cover_dump.cpp``.

The data of all runs is merged with ``verilator_coverage``, annotated sources
are written to ``build/cover/annotated``, and the report goes to
``build/cover/report.txt`` and to the console. The runs of a measurement test
are judged by the harness alone, because ``make test`` checks the MER and SER
targets.

5.2 Measures and Limits
-----------------------

Only files under ``rtl/`` are counted. A source line counts when it carries a
line point, and it is covered when every line point on it was hit in some
run, whatever the instance. Each branch point counts once. The limits are
listed below, and ``make coverage`` fails when any of them is missed.

=====================  =======================================================
Measure                Limit
=====================  =======================================================
line coverage          at least 90 % over all of ``rtl/``
branch coverage        at least 90 % over all of ``rtl/``
cover points           every point hit at least once
runs                   every run passes its own checks and leaves its data
exclusions             every row matches a point, and none of its points is
                       hit
=====================  =======================================================

``dv/coverage/exclusions.txt`` lists the file, the line or range and the
reason of each exclusion. Only code that no input can reach is listed, never
code that the tests miss. Note that the rows hold line numbers, so a change of
an excluded file must be followed by a check of its rows.

5.3 Test Plan
-------------

The features of the plan, their cover points and the runs that hit them are
listed below. A run named ``vl-ctx`` is the context unit testbench in
Verilator, and the other names are top-level tests.

========================  =========================  ===========================
Feature                   Cover point                Test
========================  =========================  ===========================
16-QAM sliced             ``qam16_sliced_c``         smoke16, ser16_ci
32-QAM sliced (cross)     ``qam32_sliced_c``         smoke16, ser32_ci
64-QAM sliced             ``qam64_sliced_c``         smoke16, ser64_ci
128-QAM sliced (cross)    ``qam128_sliced_c``        smoke16, ser128_ci
256-QAM sliced            ``qam256_sliced_c``        smoke16, nocross
OFF decided               ``state_off_c``            disable
ACQUIRE decided           ``state_acquire_c``        every top-level test
TRACK decided             ``state_track_c``          every top-level test
LOCKED decided            ``state_locked_c``         every top-level test
restart while in flight   ``restart_in_flight_c``    vl-ctx
restart on an input beat  ``restart_on_beat_c``      vl-ctx
output queue full         ``queue_full_c``           nosnap, vl-ctx
beat dropped              ``queue_drop_c``           nosnap, vl-ctx
DROP flag delivered       ``drop_flag_out_c``        nosnap, vl-ctx
input overflow            ``input_overflow_c``       vl-ctx
disabled-channel sample   ``disabled_sample_c``      every top-level test
init slot                 ``init_slot_c``            every top-level test
save slot                 ``save_slot_c``            ser16_ci to ser128_ci
restore slot              ``restore_slot_c``         vl-ctx
freeze slot               ``freeze_slot_c``          vl-ctx
misaligned address        ``err_misaligned_c``       regs, regs_nocross
unmapped address          ``err_unmapped_c``         every top-level test
write to a read-only      ``err_read_only_c``        every top-level test
read of IRQ_SET           ``err_write_only_c``       regs, regs_nocross
partial strobe            ``err_strobe_c``           every top-level test
refused QAM code          ``err_mode_c``             every top-level test
refused timing step       ``err_step_c``             regs, regs_nocross
counter clear on event    ``count_clear_event_c``    meet
IRQ_STATUS W1C on event   ``irq_clear_event_c``      backpressure
========================  =========================  ===========================

A sequencer decision is the state written at the end of a slot. WARM and COLD
have no cover point of their own. The sequencer unit testbench reaches every
transition into and out of them, and the top-level test diverge_ci reaches
COLD in the engine. OFF is decided only when a channel is disabled while its slot is in
flight. Restore slots follow a loss of lock with a valid save (dropout_ci,
in group known, whose runs the coverage does not count) and freeze slots
follow an impulse (impulse_ci). The context unit testbench reaches both
points as well. A counter clear meets an event when the write to a
status counter or to DIS_COUNT falls in the cycle of a counted event, and a
W1C of IRQ_STATUS meets an event when a cleared cause fires in the same cycle.

5.4 Results
-----------

The measured totals are given below, with the four exclusions of
``exclusions.txt`` applied.

==========  ===================  ========
Measure     Hit / points         Coverage
==========  ===================  ========
lines       1,230 / 1,238        99.4 %
branches    798 / 834            95.7 %
==========  ===================  ========

The files below 90 % of their branches are listed below. Every file is at
or above 95 % of its lines except ``tim/tqm_tim_loop.sv`` (91.3 %), whose
missed lines are the two saturation arms of the loop correction.

===============================  ========  ========
File                             Lines     Branches
===============================  ========  ========
``car/tqm_car_derot.sv``         100 %     83.3 %
``car/tqm_car_fd.sv``            100 %     71.4 %
``car/tqm_car_fd_norm.sv``       100 %     83.3 %
``car/tqm_car_jump.sv``          100 %     87.5 %
``car/tqm_car_pd.sv``            100 %     75.0 %
``common/tqm_ram_1r1w.sv``       100 %     87.5 %
``eq/tqm_eq_filter.sv``          100 %     83.3 %
``eq/tqm_eq_update.sv``          100 %     89.3 %
===============================  ========  ========

The branch misses are saturation and clamp arms of the datapath that the CI
cases never drive into. The figures come from the coverage step of ``make
ci`` (Section 7.3), in which every cover point of Section 5.3 was hit.

5.5 Lock and Recovery Targets
-----------------------------

The harness judges the lock and recovery targets from the output beats of the
design and from the counters read at the end, after every beat and counter has
been matched with the model. The model therefore predicts each outcome bit for
bit, while the target itself is checked on the design. Event times of a case
are given in transmitted symbols and are moved to beat indices by the lag of
the symbol alignment. The options are listed below, and each missed target
is printed as a line beginning with ``TARGET MISSED``. A target that the
harness cannot judge is printed as a ``FAILURE`` line and fails the test as
a harness fault. These are an event beyond the beats of the run, a
held-state check that saw no frozen slot, a counter that was not read, a
malformed rule, a MER pair that names a channel that did not run, and state
polls 32 cycles or more apart.

=========================  ====================================================
Option                     Check on every channel of the run
=========================  ====================================================
``--lock-within N``        first LOCKED beat at most N symbols after the start,
                           ``--lock-bound C=N`` sets the bound of channel C
``--never-lock``           no LOCKED beat in the whole run,
                           ``--never-lock-channel C`` sets this for channel C
                           alone
``--stay-locked``          no beat out of lock after the first LOCKED beat
``--loss-within N``        LOCKED 16 beats before each dropout, and LOCKED
                           clear at most N symbols after its start
``--relock-within N``      LOCKED again at most N symbols after that loss, 0
                           for any time before the end of the run
``--relock-bursts``        each impulse burst judged by the two bounds above
                           as a dropout is
``--erasures``             ERASURE on every beat from 8 symbols after the start
                           of each burst of 20 dB or more to its end, and on at
                           least one beat near it
``--held-state``           every frozen slot of the model in the same state as
                           the slot before it leaves the loop, gain, tap and
                           measure state of the model as it found it (see
                           below)
``--phase-jumps W``        a PHASE_JUMP beat at most W symbols after each listed
                           jump, no wrong direction among the beats whose
                           STATE bit 9 (DIR_VALID), read right after the beat,
                           is set, and no other PHASE_JUMP beat (a false
                           alarm)
``--count NAME:MIN:MAX``   the counter NAME (WARM, COLD, DIVERGE, PHASE_JUMP,
                           IMPULSE, LOCKS, LOCK_LOSS) from MIN to MAX, either
                           of which may be left empty. ``--channel-count
                           C=NAME:MIN:MAX`` replaces the rule of that name on
                           channel C, or sets it there alone
``--mer-pair C=R``         MER of channel C from the soft outputs after the
                           settling count at most ``--max-mer-cost`` below that
                           of channel R
``--mu-shift N``           all three equalizer step shifts set to N, to force a
                           coefficient blow-up
``--no-save``              SAVE_MER set to 0xFFFF, so that no save is made
``--diverge-from STATE``   at least one divergence decided in STATE, from the
                           trace below
``--cold-from STATE``      at least one change from STATE to COLD without a
                           divergence, from the same trace
=========================  ====================================================

A channel rule that names a channel the run does not hold misses its target.

The held-state check reads the model after every symbol. The gain, long
power average, band-edge correlation, timing integrator, carrier slope and its
averages, frequency and jump detector state, CMA cost and short error
average must not move in a frozen slot. The FFE and DFE taps may take the
update of the last unfrozen symbol in the first frozen slot of a run, and
the MER window and the sequencer count may only restart from 0. The check
fails when no frozen slot was seen. The design's own state is not read
there, and it agrees with the model through the beat scoreboard, which
matches every beat that follows the burst.

With either of the last two options the harness reads DIVERGE and then STATE
of every channel of the run in rounds of at most 32 cycles, which is less
than the 56-cycle issue spacing, so every state that lasts one symbol is
seen. A visit to COLD counts as a divergence when DIVERGE rose between the
last read of the state before it and the first read of the state after it.
Every COLD must be followed by ACQUIRE, and the trace is printed with the
number of beats received at each change.

A channel's symbol rate reaches the design only through Fs/Rs and its loop
settings, so the 1 MBd channels are generated at Fs/Rs of 2.86 and presented
at 20 Msps. A symbol then takes 68.6 cycles at every rate, and impairments keep
their length in symbols. The sweep tests write the default sweep of the
Recovery chapter (step 2621, range 10486, dwell 512) into SWEEP_RANGE and
SWEEP_DWELL on both sides.

5.6 Recovery Tests
------------------

The recovery tests are listed below with their group and the target of each.
CI versions are cut to run in under about 5 minutes at 20,000 cycles per
second, and the full lengths are in group ``long``.

=================  =====  ==================================================
Test               Group  Case and target
=================  =====  ==================================================
pullin_ci          ci     ``pullin_ci``, 64- and 256-QAM at 7 MBd from -4 to
                          +5 % of Rs, LOCKED within 100,000 symbols over a
                          run of 50,000
pullin5            long   ``pullin5``, ±2.5 and ±5 %, 1 and 7 MBd, LOCKED
                          within 100,000 symbols
pullin18           long   ``pullin18``, ±12 and ±18 %, 1 and 7 MBd, LOCKED
                          within 400,000 symbols
pullin5_all_7n to  long   ``pullin5_all_7n`` to ``pullin5_all_1p``, every
pullin5_all_1p            mode at ±2.5 and ±5 %, 1 and 7 MBd, LOCKED within
                          100,000 symbols
pullin18_all_7,    long   ``pullin18_all_7`` and ``pullin18_all_1``, every
pullin18_all_1            mode at ±18 %, LOCKED within 400,000 symbols
fm_ci              known  ``fm_ci``, 100 kHz peak to peak at 256-QAM and
                          31.4 dB, 1 and 7 MBd, at most 1 dB of MER against
                          a channel without FM
fm100k_7mbd,       long   the same over 120,000 and 60,000 symbols
fm100k_1mbd
dropout_ci         ci     ``dropout_ci``, 10 us dropout, loss within 2,048
                          symbols, LOCKED again within 20,000, WARM counted
dropout            long   ``dropout``, the same over 60,000 symbols
echo_sweep_ci      known  ``echo_sweep``, CableLabs 2 echo at 64- and
                          256-QAM with the carrier ±5 % off, LOCKED within
                          100,000 symbols over a run of 50,000
echo_sweep         long   the same, LOCKED within 100,000 symbols
impulse_ci         ci     ``impulse_ci``, bursts of 1 and 5 us at 20 dB,
                          channel stays LOCKED, ERASURE over the bursts
impulse            long   ``impulse``, the same with a 10 dB burst as well
burst_hold_ci      ci     ``burst_lead7``, 5 us bursts of 20, 12 and 10 dB
                          at 16-, 64- and 256-QAM and 7 MBd, channel stays
                          LOCKED, every burst counted, frozen slots hold
                          the model's state
burst_track_ci     ci     ``burst_track``, 20 dB bursts in TRACK at 64- and
                          256-QAM, 1 and 7 MBd, LOCKED without COLD
burst_warm_ci      known  ``burst_warm``, 10 us dropout once locked and a
                          20 dB burst in the WARM that follows, LOCKED again
                          within 20,000 symbols without COLD
burst_coast_ci     ci     six channels of ``burst_coast7``, 256-QAM at
                          7 MBd with a 100 us burst at 20 dB, channel stays
                          LOCKED
burst_long_ci      ci     ``burst_long``, 20 dB bursts of 200 us at 7 MBd
                          and 1.5 ms at 1 MBd, longer than the longest
                          freeze, WARM counted and LOCKED again within 20,000
                          symbols of the loss
phase_jump_ci      known  ``phase_jump_ci``, +90 and -90 degrees at 16- and
                          256-QAM, each reported, every direction given
                          right
phase_jump_p90,    long   nine jumps of one sign on each channel
phase_jump_m90
phase_jump_fa      long   ``phase_jump_fa``, 200,000 symbols with residual FM
                          and no jump, no report
jump_frac_ci       ci     ``phase_jump_frac_ci``, +90 and -90 degrees at
                          random fractions of a symbol at 16-, 64- and
                          256-QAM and 31.4 dB, each reported, every
                          direction given right
phase_jump_frac    long   ``phase_jump_frac``, nine jumps of alternating sign
                          on each channel
phase_jump_fa31    long   ``phase_jump_fa31``, the false-alarm run at 16-,
                          64- and 256-QAM and 31.4 dB
level_step_ci      known  ``level_step``, +10 dB from -24 dBFS in acquisition
                          and once locked, channel locks and stays LOCKED
level_step_pm_ci   known  ``level_step_pm``, +10 and -10 dB from -18 dBFS in
                          acquisition and once locked, 1 and 7 MBd, channel
                          locks and stays LOCKED, no loss of lock counted
hum_ci             known  ``hum_ci``, 6 % sine, triangle and square hum, MER
                          printed against a channel without hum, at most
                          1 dB apart
hum_sine to        long   the hum cases, channel stays LOCKED
hum_square
cold_early_ci      ci     ``cold_early`` with ``--no-save``, dropout leads to
                          COLD and LOCKED again within 16,385 symbols of
                          the loss, no WARM
warm12             long   ``warm12``, warm reacquisition at +12 % with the
                          sweep on, within 20,000 symbols
band_edge_ci       ci     ``band_edge`` channels 0 to 3, 16-QAM at ±14 % and
                          ±15 % with the sweep at position 0 and the offload
                          off, never LOCKED on the quarter-turn lock, COLD
                          counted
band_pass_ci       ci     ``band_edge`` channels 4 to 6, the same at +2 % and
                          ±10 %, LOCKED within the run and no COLD
band_low_ci        ci     ``band_low``, the four quarter-turn channels of
                          ``band_edge`` and true locks at 0 and ±10 %, each
                          at -33 and -40 dBFS, with the sweep at position 0
                          and the offload off, the quarter-turn channels
                          never LOCKED, the true locks LOCKED within the
                          40,000-symbol run and no COLD
band_edge18        long   ``band_edge18``, 16-QAM at +18 % with the sweep at
                          position 0, 1 and 7 MBd, never LOCKED
refl_lock1_ci      ci     ``refl_lock1``, 16-QAM at 1 MBd under a 600 ns echo
                          at -13 dB and +90 degrees with the sweep off,
                          LOCKED within 8,192 symbols and no COLD
refl_lock_ci       ci     ``refl_lock``, 16- and 64-QAM from 1 to 7 MBd under
                          the same echo at 90, 120, 240 and 270 degrees,
                          LOCKED within the lock time bound of the
                          constellation and no COLD
short_echo_ci      ci     ``short_echo``, 16-QAM at 7 MBd under a half-symbol
                          echo at -8 or -10 dB, LOCKED within 8,192 symbols
                          and no COLD
false_lock         long   ``false_lock``, 16-QAM at +18 % with the sweep on,
                          LOCKED within 400,000 symbols after at least one COLD
diverge_ci         ci     ``diverge``, every step shift 0, DIVERGE and COLD
                          counted
fm_impulse7_ci     ci     ``fm_impulse`` at 7 MBd, 256- and 64-QAM, a 40 us
                          burst at 20 dB at the steepest point of 100 kHz
                          peak-to-peak FM, channel stays LOCKED, ERASURE
                          over the burst
fm_impulse1_ci     known  the same at 1 MBd with a 5 us burst. Neither
                          channel leaves ACQUIRE under the FM.
diverge_acq_ci     ci     ``diverge`` over 1,050 symbols, every step shift
                          0, divergence from ACQUIRE
diverge_track_ci   ci     ``diverge`` over 4,900 symbols, FFE step shift 0,
                          divergence from TRACK, never LOCKED
diverge_lock_ci    ci     64-QAM channel of ``diverge``, FFE step shift 0,
                          lock MER of 10 dB and LOSS_ERR at 0xFFFF, so
                          that the first window of TRACK locks and only
                          divergence leaves LOCKED, divergence from LOCKED
diverge_warm_ci    ci     ``diverge_warm``, 256-QAM at 1 and 7 MBd, 10 us
                          dropout once locked after which the signal returns
                          8 dB stronger, AGC shift 12 and impulse detection
                          off (IMP_SHIFT 15), divergence of the CMA cost
                          from WARM while the restored coefficients are held
timeout_cold_ci    ci     ``diverge`` over 4,900 symbols, TRACK_TIMEOUT 2
                          (512 symbols), TRACK to COLD without divergence,
                          never LOCKED
dfe_runaway_ci     ci     the 64-QAM channels of ``cable_cl1`` at 7 and
                          1 MBd with DFE_LIMIT 255 and DFE_CMA_SHIFT 2, three
                          divergences each into COLD and no lock, then the
                          preset MODE word and a restart, LOCKED
acq_echo_ci        ci     ``cable_cl2`` over 7,000 symbols with
                          DFE_CMA_SHIFT 10, so that the DFE adapts in
                          ACQUIRE, every beat matched to the model
=================  =====  ==================================================

A relock through COLD has the lock time bound of the sequencer chapter,
counted from the first symbol in ACQUIRE (Loss of Lock Timing in the
Recovery chapter). The harness counts from the first beat out of lock,
which is the COLD symbol, so the bound of ``cold_early_ci`` is 16,384
symbols of 256-QAM plus the COLD slot.

The MER figures, the lock times, the detection and false-alarm rates and the
counters are measured on the design. The model predicts the same beats and
counters, so a scoreboard mismatch fails the test before a target is judged.
The lock and loss bounds are the figures of the requirements. The 1 dB bound
of the hum test is the one of the FM target, because no figure is given for
hum. The register map gives no means to force a false lock or a blow-up
directly, so the tests use the configuration words above.

The register test ``regs`` also reads RESTART_PENDING of a running channel
back to back around a CH_RESTART write, two cycles before and two cycles after
the write's access cycle, which is the closest the port allows. The flag must
read clear before the write, and set after it unless the first sample kept
shows that the restart had already run.

5.7 Pull-in Results
-------------------

The pull-in tests run every channel with the default sweep and judge the
first output beat with LOCKED set, which must come within 100,000 symbols
for the ±2.5 and ±5 % cases and within 400,000 symbols for the ±18 % cases.
The lock times below were measured on the bit-exact model with ``make
model-long`` over the full case, and on the design with ``make top-<test>``
over the run given under each table. A channel that never locked is given
with the number of beats it delivered.

The model used to let a dwell expiry in ACQUIRE take precedence over the
hand-over to TRACK, against the order of the Sequencer chapter. At 32-QAM,
where the hand-over does not wait for ``fd_lock``, ACQUIRE is left for TRACK
after 2,048 symbols at every visit, so the expiry after 8,192 symbols of
ACQUIRE falls on the symbol of a hand-over. The design went to TRACK there
and the model to COLD. The model now follows the chapter, and the 32-QAM
channels were run again on the design after the correction.

The following table gives the result by constellation over the six cases.

=============  ===========================  ===========================
Constellation  ±2.5 and ±5 %                ±18 %
=============  ===========================  ===========================
16-QAM         8 of 8, 9,217 to 42,637      4 of 4, 81,565 to 92,908
32-QAM         4 of 8, 35,841 to 56,323     0 of 4
64-QAM         8 of 8, 8,193 to 32,896      4 of 4, 37,000 to 60,103
128-QAM        0 of 8                       0 of 4
256-QAM        6 of 8, 19,736 to 40,918     3 of 4, 189,697 to 314,356
=============  ===========================  ===========================

The 32-QAM channels lock only at ±5 %, which lies 1 % of Rs from the sweep
positions at ±4 %, and no 128-QAM channel locks. Both have no frequency aid,
so the carrier loop must pull in the whole distance from the nearest
position on its own. The sweep leaves up to 2 % of Rs to the loop. The
256-QAM channels at +2.5 % and 7 MBd, at -5 % and 1 MBd and at +18 % and 7
MBd do not lock within their bounds. No locked channel lost lock.

The following table gives the lock times of ``pullin5_all_7n``, every mode
at 7 MBd and -2.5 and -5 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    -2.5 %   9,217
1        16    -5 %     38,050
2        32    -2.5 %   not locked after 110,009
3        32    -5 %     56,323
4        64    -2.5 %   32,896
5        64    -5 %     30,330
6        128   -2.5 %   not locked after 110,009
7        128   -5 %     not locked after 110,010
8        256   -2.5 %   36,095
9        256   -5 %     35,976
=======  ====  =======  ============================

``make top-pullin5_all_7n`` ran the full case on the design, and all
1,100,070 beats matched the model.

The following table gives the lock times of ``pullin5_all_7p``, every mode
at 7 MBd and +2.5 and +5 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    +2.5 %   13,313
1        16    +5 %     18,009
2        32    +2.5 %   not locked after 110,006
3        32    +5 %     35,841
4        64    +2.5 %   12,289
5        64    +5 %     10,241
6        128   +2.5 %   not locked after 110,008
7        128   +5 %     not locked after 110,009
8        256   +2.5 %   not locked after 110,009
9        256   +5 %     19,736
=======  ====  =======  ============================

``make top-pullin5_all_7p`` ran the full case on the design, and all
1,100,068 beats matched the model.

The following table gives the lock times of ``pullin5_all_1n``, every mode
at 1 MBd and -2.5 and -5 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    -2.5 %   11,265
1        16    -5 %     42,637
2        32    -2.5 %   not locked after 110,008
3        32    -5 %     43,010
4        64    -2.5 %   12,289
5        64    -5 %     8,193
6        128   -2.5 %   not locked after 110,008
7        128   -5 %     not locked after 110,009
8        256   -2.5 %   40,918
9        256   -5 %     not locked after 110,010
=======  ====  =======  ============================

``make top-pullin5_all_1n`` ran the full case on the design, and all
1,100,071 beats matched the model.

The following table gives the lock times of ``pullin5_all_1p``, every mode
at 1 MBd and +2.5 and +5 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    +2.5 %   16,385
1        16    +5 %     18,864
2        32    +2.5 %   not locked after 110,006
3        32    +5 %     35,841
4        64    +2.5 %   8,193
5        64    +5 %     21,035
6        128   +2.5 %   not locked after 110,007
7        128   +5 %     not locked after 110,009
8        256   +2.5 %   27,609
9        256   +5 %     24,117
=======  ====  =======  ============================

``make top-pullin5_all_1p`` ran the full case on the design, and all
1,100,064 beats matched the model.

The following table gives the lock times of ``pullin18_all_7``, every mode
at 7 MBd and ±18 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    -18 %    92,908
1        16    +18 %    88,343
2        32    -18 %    not locked after 420,076
3        32    +18 %    not locked after 420,090
4        64    -18 %    60,103
5        64    +18 %    57,265
6        128   -18 %    not locked after 420,044
7        128   +18 %    not locked after 420,044
8        256   -18 %    189,697
9        256   +18 %    not locked after 420,047
=======  ====  =======  ============================

``make top-pullin18_all_7`` ran the full case on the design. All 3,360,272
beats of the eight channels other than 32-QAM matched the model. That run
predates the model correction given above, and its 32-QAM channels parted
from the model at beats 74,653 and 32,771 and never locked. After the
correction the two 32-QAM channels alone matched the model over 200,035
beats, about 100,000 each, with the options of the same target and
``--channel 2 --channel 3 --samples 285714``.

The following table gives the lock times of ``pullin18_all_1``, every mode
at 1 MBd and ±18 % of Rs.

=======  ====  =======  ============================
Channel  QAM   Offset   LOCKED after (symbols)
=======  ====  =======  ============================
0        16    -18 %    89,818
1        16    +18 %    81,565
2        32    -18 %    not locked after 420,102
3        32    +18 %    not locked after 420,089
4        64    -18 %    56,353
5        64    +18 %    37,000
6        128   -18 %    not locked after 420,041
7        128   +18 %    not locked after 420,048
8        256   -18 %    314,356
9        256   +18 %    205,530
=======  ====  =======  ============================

``make top-pullin18_all_1`` ran the full case on the design. All 3,780,355
beats of the nine channels other than channel 3 matched the model. That run
predates the model correction given above, and channel 3 parted from the
model at beat 58,541 and never locked. After the correction channel 3 alone
matched the model over its first 100,024 beats, with the options of the same
target and ``--channel 3 --samples 285714``.

The range of the carrier loop on its own was measured on ``pullin_cross``
with the sweep off, over 40,000 symbols at 7 MBd, with ``make model-long``.
The following table gives the lock times.

=======  ==============  ==============
Offset   32-QAM          128-QAM
=======  ==============  ==============
0.00 %   2,049           3,073
0.25 %   3,073           29,697
0.50 %   13,313          not locked
0.75 %   18,433          not locked
1.00 %   18,433          not locked
1.25 %   not locked      not locked
1.50 %   33,793          not locked
2.00 %   not locked      not locked
=======  ==============  ==============

The loop on its own pulls in about 1 % of Rs at 32-QAM and 0.25 % at
128-QAM. The 4 % step of the default sweep leaves up to 2 % to the loop. The
case has no test of its own. The design simulator ran it with ``--keep-going
--lock-within 40000``, where the bound serves only to print the lock times,
and all 640,096 beats matched the model.

6 Netlist Checks
================

The synthesized netlist is checked in three ways: it is proved equal to the
RTL, it runs one top-level test against the bit-exact model, and it is
started from X to show that reset brings every control output to a known
value. The same targets take the routed netlist through a make variable. All
of them run outside CI except the reset test on the RTL, which is part of
``make test``.

6.1 Equivalence
---------------

``make eq`` synthesizes the flat design as ``make synth`` does, keeping the
inner stages of synthesis and a word-level reference of the RTL, and then
proves the netlist equal to the reference in the equivalence checker. The
memory macros are compared at their pins, and ``clk`` is the only clock.
After one edge with ``rst_n`` low, each state of the netlist must behave as
some state of the RTL, and an X of the RTL gives the netlist no freedom. Only a proof passes. A
difference, an undecided proof, a refused input and a run beyond the wall
budget all fail.

The variables of the target are listed below. A routed netlist is proved by
the same command, with ``EQ_NETLIST`` naming it and ``EQ_HINTS`` naming the
stages of the synthesis run that it came from (empty for none). Files from
outside ``build/eq/in`` are copied there first, because the checker reads its
inputs only from a folder below its own and through no link.

==============  ===================================  ===========================
Variable        Default                              Meaning
==============  ===================================  ===========================
``EQ_NETLIST``  ``build/eq/in/tqm_top.v``            netlist to prove
``EQ_HINTS``    ``build/eq/in/stages``               stages of its synthesis
``EQ_BUDGET``   5400                                 wall budget in seconds
``EQ_THREADS``  3                                    threads of synthesis and
                                                     of the proof
``EQ_RSS_GB``   10                                   memory budget of the proof
``EQ_UNSET``    empty                                what a register that no
                                                     reset sets may power up
                                                     as (empty for the
                                                     checker's default)
``EQ_DIR``      ``build/eq``                         folder of the check
==============  ===================================  ===========================

The flat netlist is too large for the checker to decide, so ``make eq-units``
takes the design one unit at a time. For each unit of the ``make synth-area``
list the top level is synthesized with the other eight units as black boxes,
and the netlist is proved against a reference with the same boxes, which are
compared at their pins. The unit under proof therefore keeps the parameters
and interface widths that the top level gives it. A last run (row ``top``)
has all nine units as boxes. Each proof is a run of ``make eq`` in its own
folder under ``build/eq_units``, and the target prints one row for every run
(cells, result and seconds) and fails unless every proof passes.

Together these proofs cover the RTL of the whole design, but the netlists
they prove are not the flat netlist of ``make synth``. Synthesis of the flat
design optimises across the unit boundaries, so its cells and registers
differ from those of the unit netlists joined at their pins. The unit proofs
show that synthesis maps each unit correctly in its place in the design. They
carry over to a layout only when the layout is made from the same netlists.

Note that a unit synthesized as its own top (``make synth TOP=tqm_eq``, and
the unit layouts of ``make pnr PNR_BLOCKS=...``) is not the unit of the
design. Its interface ports take the default width of their interface
(8 bits for a context segment) instead of the width set in the top level, so
such a netlist is proved only against the same narrow RTL.

``make eq-routed`` carries the unit proofs over to the layout. ``make pnr``
synthesizes the design with the nine units kept as modules, each built in
its place with the ports of its RTL, and lays it out with the modules kept,
so the routed netlist holds the top level and the nine units apart. For each
row of ``make eq-units``, ``syn/unit_netlist.py`` cuts the routed netlist
down to the routed top level and the routed unit, and gives the other
instances the names of the boxes in that row's reference. The proof then
runs as in ``make eq-units``, with the stages of the synthesis of
``make pnr`` as hints. The row ``top`` proves the routed top level over all
nine boxes. Together the ten proofs cover every cell of the routed netlist
but the physical cells (fill, taps and end caps), which the router leaves
out of the netlist.

6.2 Gate-Level Test
-------------------

``make gate`` builds the top-level harness of Section 4.3 against the
netlist, with the cell models of the ASAP7 kit and the memory macro models,
and runs ``smoke16`` with its seed and options from the test list. Every beat
is compared with the bit-exact model exactly as in ``make test``, and the
status check at the end is the same. ``GATE_NETLIST`` names another netlist
and ``GATE_TEST`` another test. ``GATE_OPTIONS`` are appended to the test's
own options, so a shorter run is asked for with ``--samples`` and the
comparison is never relaxed.

6.3 Reset From X
----------------

``dv/tb/gate/tqm_xreset_tb.sv`` starts the design in a four-state run with
every register and memory at X. It holds ``rst_n`` low for one rising edge,
which is the whole reset of the Interface Specification, and checks
``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` for
X or Z in every cycle from the one after that edge. ``prdata`` is checked in
the cycle that completes each read, where APB defines it. An access that
does not complete within 16 cycles fails. The phases of the run are listed
below.

=========  ======  ============================================================
Phase      Cycles  Activity
=========  ======  ============================================================
idle       300     input beats for random channels, all disabled, at up to
                   one per cycle, and random output ready
registers  about   reads of ID (must be 0x5451414D), BUILD, DIS_COUNT and MODE
           300     of channel 0 (must be its reset value), a MODE write read
                   back, a write to ID and a read of an unmapped address
                   (both must end with ``pslverr``), an interrupt cause set
                   and cleared through IRQ_ENABLE, IRQ_SET and IRQ_STATUS,
                   with ``irq`` checked after each
idle       300     as the first phase
one        3,000   channel 0 enabled and fed one beat every 24 cycles (20 Msps),
channel            then its STATE read and the channel disabled
idle       300     no input
=========  ======  ============================================================

``make xreset-rtl`` runs it on the RTL and ``make xreset-gate`` on the
netlist, which runs with the cell models' specify blocks off so that its
registers take their inputs at the clock edge. A run of the same testbench
without the reset edge fails on both, with ``m_axis_tvalid`` and ``irq`` at X.

6.4 Results
-----------

The results are listed below. The flat netlist is that of ``make synth``
(455,851 cells and 96,546 registers on revision 2ed81ec, 457,444 cells on revision
6173629). The gate-level and reset rows were run on revision 6173629 and not
rerun on this one. The runs shared the host with other
work, so their times are only a guide.

==================  ======================================  ===================
Check               Result                                  Make target
==================  ======================================  ===================
equivalence, flat   not proved, which fails: no answer      ``make eq``
netlist             (exit 2) within a budget of 2,280 s
                    with the reset in the job, and none
                    after 3,641 s without it. On this
                    revision (457,444 cells) with
                    ``EQ_UNSET=chosen_after_reset``, no
                    answer (exit 2) at the end of a
                    2,400 s budget on two threads, peak
                    6.1 GB, because no relation between
                    the registers was found
equivalence,        not proved, which fails: the checker    ``make eq-routed``
routed netlist      refused all ten cut netlists (exit 3),
                    because a top-level net has no driver
                    in the routed netlist
gate-level test     ``smoke16`` in full, 644,268 cycles      ``make gate``
                    and 28,785 beats, every beat equal to
                    the model, the same counts as the RTL,
                    in 475 s (1,356 cycles/s)
reset from X, RTL   4,040 cycles checked, 7 reads, 25       ``make xreset-rtl``
                    beats, no X, in 5 s
reset from X,       the same counts, no X, in 106 s         ``make xreset-gate``
netlist
==================  ======================================  ===================

The proofs of ``make eq-units`` on revision 6173629 are listed below, one run at
a time on one thread of a shared host. The cells are those of each run's
netlist, which holds the unit and the top level (7,275 cells with every unit
as a box). Every run passed with exit 0, with the eight or nine boxes
compared at their pins, in 12 minutes in all with synthesis. The largest
proof, the equalizer, peaked at 3.3 GB.

============  ========  ======  =======
Unit          Cells     Result  Seconds
============  ========  ======  =======
tqm_reg       61,190    pass    78
tqm_ctx       100,524   pass    81
tqm_car_mix   29,269    pass    49
tqm_tim       47,877    pass    63
tqm_agc       27,855    pass    29
tqm_eq        153,901   pass    95
tqm_car       76,050    pass    79
tqm_slc       12,097    pass    12
tqm_sup       15,127    pass    13
top           7,275     pass    7
============  ========  ======  =======

The runs of ``make eq-routed`` on the routed netlist of ``make pnr`` of this
revision are listed below. The cells are the cell instances of each cut
netlist, the unit and the routed top level with the other units as boxes.
Every run ended within 2 s with exit 3, because the net that carries one bit
of the context store's ``slot.slot`` output to the other units has no driver
in the top level. The router rebuffered that bit there, and the netlist that
it writes with the units kept leaves the end of the buffer chain apart from
the net that the units read. No proof has therefore been made on a routed
netlist.

============  ========  ==============
Unit          Cells     Result
============  ========  ==============
tqm_reg       91,253    fail, exit 3
tqm_ctx       128,257   fail, exit 3
tqm_car_mix   49,526    fail, exit 3
tqm_tim       68,857    fail, exit 3
tqm_agc       47,278    fail, exit 3
tqm_eq        184,749   fail, exit 3
tqm_car       176,968   fail, exit 3
tqm_slc       31,852    fail, exit 3
tqm_sup       34,102    fail, exit 3
top           26,211    fail, exit 3
============  ========  ==============

6.5 Layout Checks
-----------------

``make pnr`` lays out the whole design at 2083 ps with the units kept as
modules and fails unless every check below passes on the routed layout. The
hold buffers are counted, and ``make pnr-hold`` reads the earliest path
through every twentieth of them at BC and counts them by the kind of their
start and end. The results on the RTL of revision 6173629 are listed below. The layout
fails on hold at BC, by 0.6 ps on one data pin of an equalizer line RAM.

==================  ======================================  ===================
Check               Result                                  Make target
==================  ======================================  ===================
setup at WC and BC  +74.9 ps and +535.5 ps                  ``make pnr``
hold at BC and WC   -0.6 ps (fails) and +5.8 ps             ``make pnr``
routing             0 DRC violations, 0 unrouted nets,      ``make pnr``
                    0 opens
power grid          every VDD and VSS shape and supply pin  ``make pnr``
                    connected, 0 grid vias left out, at
                    least 88 vias per net on every RAM
                    macro
hold buffers        104,040 of 602,661 cells. Of a sample   ``make pnr``,
                    of 5,202: 4,426 between registers, 85   ``make pnr-hold``
                    from data inputs, 58 from ``rst_n``,
                    none at a RAM pin, 633 on no timed
                    path
==================  ======================================  ===================

7 Context Store Proof
=====================

7.1 Proof
---------

``dv/formal/tqm_ctx_formal.sv`` wraps ``tqm_ctx`` with every input free,
segments two bits wide in flop arrays, and one watched channel that is chosen
freely in reset and then held. ``dv/formal/tqm_ctx.sby`` proves its
assertions unbounded with the PDR engine of ABC. The assertions fall into
eleven groups, and each group is proved by a task of its own: ``issue`` (issue
phase, spacing and channel), ``seg0`` to ``seg8`` (read strobe and read row of
one segment, the saved COEF row included in ``seg3``) and ``saved`` (the
saved-valid flag). ``make formal`` runs the 22 tasks of two and three channels
in parallel, and it fails unless every task ends with PASS. A task also fails
when its selection does not keep exactly the assertions of its group, so a
renamed label cannot leave a proof with nothing to prove. The tasks that take
every assertion at once (``ch2``, ``ch3`` and ``ch4``) are kept for runs on
request. A group whose assertion fails ends in ERROR instead of FAIL and
leaves no trace, because the witness conversion of SymbiYosys fails on a
model from which assertions were removed. The step fails either way, and the
task of the same channel count that takes every assertion writes the trace.
With one assertion of ``g_seg[s].a_read_row`` inverted in a copy of the tree,
``ch3_seg7`` failed after 8 to 28 s, and ``ch2`` failed after 95 s with the
trace of ``g_seg[7].a_read_row``.

The engines were timed as listed below, in wall-clock time on the 8-core
development host, which other jobs loaded to between 20 and 57 at the time,
so a dedicated host is faster. The rows of PDR per group come from ``make
formal`` with two jobs, which took 1,178 s for all 22 tasks. The row of all
assertions at two channels comes from ``make formal FORMAL_TASKS=ch2`` on the
previous revision, which was the CI proof until now. The SMT engines ran in
k-induction (``mode prove``, depth 60) with a limit of 300 s per task.

==========================  =====================  =========================
Engine                      Two channels           Three channels
==========================  =====================  =========================
abc pdr, per group          8 to 265 s per group,  11 to 779 s per group,
                            558 s summed           1,667 s summed
abc pdr, all at once        1,268 s (702 s of      about 41 minutes in an
                            processor time)        earlier run
smtbmc yices                ``seg0`` undecided     ``seg0`` undecided
smtbmc bitwuzla             not run                ``seg0`` undecided
smtbmc boolector            not run                ``seg0`` undecided
==========================  =====================  =========================

PDR proved ``seg0`` in 14 s at two channels and in 12 to 79 s at three, where
no SMT engine decided it within 300 s, so the SMT engines were not tried on
the other groups. yices had no answer for all assertions at two channels after
440 s either. The longest group is ``seg5`` (the SLC row), and a dedicated
host with one core per task finishes the step in about the time of that
group.

7.2 Assertions in Simulation
----------------------------

Every proved assertion has a concurrent twin in
``dv/checkers/tqm_ctx_chk.sv``, which is bound into ``tqm_ctx``. The pairs
are listed below. Each twin runs in the context unit testbench, in Verilator
(``vl-ctx``) and in the simulator (``sim-ctx``), in ``make test``, and through
the mutant rows of the context unit.

==========================  ==============================  ====================
Proved assertion            Concurrent twin                 Difference
==========================  ==============================  ====================
``a_issue_phase``           ``a_issue_phase``               none
``a_spacing``               ``a_spacing``                   every channel
``a_issue_channel``         ``a_issue_channel``             none
``g_seg[s].a_read_valid``   ``g_port[s].a_read_valid``      none
``g_seg[s].a_read_row``     ``g_port[s].a_read_row``        every channel, full
                                                            widths
``g_seg[3].a_read_saved``   ``g_port[3].a_read_row`` on a   every channel, full
                            restore slot                    widths
``a_saved_valid``           ``g_saved[c].a_saved_valid``    every channel
==========================  ==============================  ====================

Segment s runs in the order TIM, AGC, EQ, COEF, CAR, SLC, SUP, TIM line and
EQ line from 0 to 8 on both sides. The proof watches one channel with two-bit
segments, and the twins check every channel at the widths of the testbench.
The twins forget the last write of every row at a reset and check a row again
once it has been written, while the proof carries the rows across a reset,
because the rows are not reset. Each twin was seen to fail on a fault planted
in a copy of the RTL (read row, read strobe, saved-valid flag, issue phase
and restore row), both in Verilator and in the simulator.

8 CI Run
========

8.1 Steps
---------

``make ci`` runs lint, test, elab, formal, coverage and mutants in this order,
each with ``CI_JOBS`` jobs (the number of cores by default). A step runs even
when an earlier one has failed, and each step prints its wall-clock time. The
builds and runs of each step are listed below.

==========  ==================================================================
Step        Builds and runs
==========  ==================================================================
lint        three builds in Verilator and slang, every file in Verible, every
            document
test        8 unit testbenches in Verilator and in the simulator, and 3
            top-level simulators, all Verilator builds with coverage, then
            every unit run and every top-level test of groups ``ci`` and
            ``known``
elab        three builds in synthesis lint
formal      22 proof tasks, 11 groups at two and at three channels
coverage    no build and no run, a merge of the data of the test step
mutants     one copy of the tree and one build of the row's test per row,
            without coverage and, for a top-level test, at -O1
==========  ==================================================================

Before this arrangement the coverage step built the 8 unit testbenches and
the 3 top-level simulators again with coverage and ran the 29 top-level tests
and the 8 unit runs a second time, and the formal step proved every property
at two channels in one task. A mutant row still needs a build of its own,
because its RTL differs. The two band-edge tests, which run the whole
60,000-symbol case, ``band_low_ci`` with its 40,000 symbols and the known
tests are the longest of the top-level set, so they start first. In the run
of Section 7.3, which did not hold ``band_low_ci``, the two band-edge tests
took about 510 s each, started among the last and ran until 30 s before the
end of the step.

8.2 Build Settings
------------------

The optimization level of the top-level simulator was measured on the
default build without coverage, with the build command of ``make top-smoke16
COVER=0 TOP_JOBS=2`` and ``TOP_OPT`` set to each level, on the shared host.
The build time is wall-clock time, and the run is that of ``top-smoke16``.

=========  ==========  =============================================
Level      Build       Run of ``smoke16``
=========  ==========  =============================================
-O2        311 s       16.3 s processor time
-O1        229 s       17.6 s processor time
-O0        146 s       not finished after 11 minutes of wall-clock time
=========  ==========  =============================================

-O2 stays the level of the test step, whose default build serves 34 runs, and
a mutant row builds at -O1, because its build serves one short run. The unit
testbenches keep the default of Verilator (-Os). On ``tqm_slc_tb``, whose run
is the longest of the units, the build command of ``make tb-vl-slc COVER=0``
at -O1 took 23 s against 29 s of wall-clock time, and its run 15 s against
25 s, while the run at -O0 took 104 s. The other units were not measured, so
the level was left as it is.

8.3 Run Time
------------

The time of each step is given below for the previous revision, run step by
step with three jobs on a shared host, and for a full ``.ci/run`` of this
revision on a clean clone with an empty HOME, on the 8-core development host
while one gate-level simulation and one synthesis of the units ran beside it.

==========  ====================================  ==============================
Step        Previous revision                     This revision
==========  ====================================  ==============================
lint        63 s                                  18 s
test        stopped after 27 min with the three   994 s
            top-level builds unfinished
elab        3 s                                   1 s
formal      1,268 s for two channels              312 s for two and three
                                                  channels
coverage    a second build and run of every       1 s, merge only
            Verilator test of group ci
mutants     not run                               304 s
total       55 to 60 min in earlier full runs     1,630 s
==========  ====================================  ==============================

In this run all 48 runs of the test step passed, the 13 known tests missed
their targets with no scoreboard mismatch, the coverage step passed with
1,237 of 1,241 lines (99.7 %), 762 of 798 branches (95.5 %) and every cover
point hit, and the mutant table gave 27 killed, 1 equivalent and 2 waived.
