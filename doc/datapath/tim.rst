Timing Recovery
---------------

The timing unit (``tqm_tim``) produces two samples per symbol of one channel,
the mid sample and the on-time sample, half a symbol apart. It reads four
mixed samples around each sample position from the channel's buffer,
interpolates between them with a cubic Farrow interpolator, and filters the
two interpolants with the matched filter. The AGC scales both matched-filter
outputs and returns them, and a Gardner detector on the scaled pair drives a
proportional-integral loop that sets the step to the next symbol. The unit
also tells the context store how many samples the symbol consumed and how
many the next symbol needs.

Every equation below acts on the I and Q components separately and in the
same way, except the detector, which combines them. Positions and steps are
unsigned and counted in units of 2^-24 input samples from the channel's read
base, which the context store advances by the consumed count after each
symbol.

Context
~~~~~~~

The unit keeps its context in two segments. The loop state (TIM) is read at
``TTimRd`` (cycle 0) and written back at ``TTimWr`` (cycle 38). The
matched-filter line (the TIM line segment) is read at ``TLineRd`` (cycle 17), one cycle
before the filter takes the mid vector, and written back at ``TLineWr``
(cycle 19), as soon as the on-time interpolant completes the new line. On a
slot with ``init`` set the read data of both segments is ignored and the
reset values are used instead. The following table lists the fields.

=========  ========  =====================  =========================================  ==============
Field      Segment   Format                 Meaning                                    Reset
=========  ========  =====================  =========================================  ==============
``frac``   TIM       U0.24                  fraction P of the last on-time position    0
``step``   TIM       U8.24                  step S of this symbol, samples per T/2     ``tim_step``
``integ``  TIM       signed 32, 2^-32       loop integrator I, samples per T/2         0
``prev``   TIM       complex 16             AGC-scaled on-time sample of the last      0
                                            symbol
``line``   TIM line  23 complex 16          matched-filter delay line L[0..22],        0
                                            L[0] newest
=========  ========  =====================  =========================================  ==============

The packed struct ``tim_ctx_t`` of ``tqm_tim_pkg`` holds the TIM fields in
the order ``prev``, ``integ``, ``step``, ``frac`` from the most significant
bit down, 120 bits in all (``TimCtxW``). The TIM line row is ``line_t``, 736 bits
(``TimLineW``), with element k at bits 32 k and up. Every complex word holds
Q above I.

Sample Positions
~~~~~~~~~~~~~~~~

The mid and on-time positions of the symbol follow from the stored fraction
and step:

* P_mid = P + S
* P_on = P_mid + S

For each position X the integer part n = floor(X / 2^24) names the input
sample just before the interpolant, and the interpolation phase is the top
16 bits of the fraction, mu = floor(wrap(X, 24) / 2^8), unsigned. The cubic
interpolant needs samples n - 1 to n + 2, so the unit requests the window at
offset n - 1 from the read base (5 bits), the mid window at ``TWinMid`` and
the on-time window at ``TWinOn``. The buffer returns them, mixed, as four
13-bit complex samples x[0] to x[3] (``smp[0]`` to ``smp[3]``, x[0] is
sample n - 1) at ``TMixMid`` and ``TMixOn``.

TIM_STEP must lie between 1.25 and 10 samples (0x01400000 to 0x0A000000),
that is Fs/Rs between 2.5 and 20, and the loop keeps S between 1 and 12
samples. P_mid therefore lies in [1, 13) and
P_on in [2, 25), so both window offsets fit in 5 bits and no window reaches
past sample 26 of the buffer.

Interpolator
~~~~~~~~~~~~

The interpolator evaluates the cubic Lagrange polynomial through x[0] to x[3]
at n + mu 2^-16 in Farrow form, scaled by 6 so that every coefficient is an
integer combination of the samples. The coefficients are exact:

* c3 = -x[0] + 3 x[1] - 3 x[2] + x[3]   (16 bits signed)
* c2 = 3 x[0] - 6 x[1] + 3 x[2]         (17 bits)
* c1 = -2 x[0] - 3 x[1] + 6 x[2] - x[3]  (17 bits)
* c0 = 6 x[1]                          (16 bits)

Horner's rule in mu follows, each product floored:

* h2 = asr(c3 mu, 16) + c2
* h1 = asr(h2 mu, 16) + c1
* z = sat(asr(h1 mu, 16) + c0, 16)

h2 and h1 stay within 17 bits and the last sum within 16 bits for any
13-bit input, so the saturation never acts on mixer output. The output z is
6 times the interpolant in input units: a full-scale input of 2048 gives
12288. The unit passes the pair (z_mid, z_on) to the AGC at ``TInterp``.

Matched Filter
~~~~~~~~~~~~~~

The matched filter is a 24-tap T/2 FIR with symmetric taps
h[k] = h[23 - k] = ``mf_coef[mf_bank][k]`` for k from 0 to 11, signed 16
bits with 1.0 at 2^15. Its input vectors, newest first, are

* u_mid = [z_mid, L[0], L[1], ..., L[22]]
* u_on = [z_on, z_mid, L[0], ..., L[21]]

and each output folds the symmetric taps before the multiply:

* f = rsat(sum over k = 0..11 of h[k] (u[k] + u[23 - k]), 15, 16)

The sum is exact (36 bits signed is enough for any register values). The
unit passes the pair (f_mid, f_on) to the AGC at ``TMf``, and writes back the
line [z_on, z_mid, L[0], ..., L[20]] at ``TLineWr``.

Because the taps of every bank are symmetric, the group delay of every bank
is 11.5 half-symbols, whatever values its registers hold. The Band-Edge Check
of the Recovery chapter rests on this delay.

The reset values of the four banks are root-raised-cosine taps sampled at
T/2, at the times (k - 11.5) / 2 symbols, with the roll-off factors of the
table below. Each bank is scaled so that the absolute values of its 24
integer taps sum to at most 32767, which keeps every output of any 16-bit
input inside 16 bits. The taps are rounded to the nearest integer, and the
scale is lowered in small steps until the sum holds.

The following table gives the default banks, tap 0 to tap 11.

====  ========  ================================================================
Bank  Roll-off  h[0] to h[11]
====  ========  ================================================================
0     0.12      -24 -328 97 464 -217 -659 427 982 -868 -1740 2419 8158
1     0.15      39 -256 19 414 -133 -640 348 1003 -810 -1816 2429 8476
2     0.18      79 -168 -46 342 -50 -598 263 1005 -742 -1881 2428 8779
3     0.25      69 28 -115 129 100 -431 61 951 -556 -2008 2403 9530
====  ========  ================================================================

The package ``tqm_mf_rom_pkg`` holds these values as ``MfCoefReset``, written
by ``rtl/tim/gen_mf_rom.py``. The DC gain of the banks is 0.53 to 0.62, and
the AGC absorbs it.

Timing Error Detector
~~~~~~~~~~~~~~~~~~~~~

The AGC returns the scaled pair (y_mid, y_on) at ``TAgcOut``. With the stored
previous on-time sample y_prev the Gardner detector forms

* d = asr(y_prev - y_on, 1), per component (16 bits)
* r = d.i y_mid.i + d.q y_mid.q (exact, 33 bits)
* e = sat(asr(r, 14), 16)

A sample position late by a fraction of a symbol gives a negative mean error.
The previous sample is replaced by y_on on every slot, frozen or not.

Loop Filter
~~~~~~~~~~~

The loop is a proportional-integral filter with gains set by right shifts.
The integrator I is kept in units of 2^-32 samples per half symbol and the
correction c in units of 2^-24. The shifts depend on the sequencer state of
the slot (``slot.mode.state``): in LOCKED kp = ``tim_gain.kp_lock_shift`` and
ki = ``tim_gain.ki_lock_shift``, and in every other state
kp = ``tim_gain.kp_shift`` and ki = ``tim_gain.ki_shift``:

* I' = sat(I + sat(asr(e 2^24, ki), 32), 32)
* c = sat(asr(I', 8) + asr(e 2^16, kp), 32)
* S' = min(max(``tim_step`` + c, 2^24), 12 2^24)

When ``gate.freeze`` is high for the slot, I' = I and the proportional term
is left out of c, so the NCO runs at the frequency of the integrator:

* c = sat(asr(I, 8), 32)

The step of the last symbol before the freeze must not be held instead,
because its proportional term is a single noisy detector output. In the
1 us burst of the impulse test at 7 MBd the held step moved the sample
position by 0.3 samples (0.1 symbol) over a freeze of 58 symbols, and the
256-QAM channel lost lock 16 symbols after the freeze ended.

The integrator I' is reported as ``met.tim_freq`` at ``TMet``.

Sample Accounting
~~~~~~~~~~~~~~~~~

The symbol consumes the samples before its on-time position, and the next
symbol starts from what is left:

* consumed = floor(P_on / 2^24)
* P' = wrap(P_on, 24)
* need = floor((P' + 2 S') / 2^24) + 3

Both counts are reported at ``TNeed`` (cycle 38), consumed is at most 24 and
need at most 27. The context store advances the read base by consumed, and
the next symbol issues only when need samples are in the buffer. The unit
writes P', S', I' and y_on as the new y_prev at ``TTimWr``.

Loop Gain Presets
~~~~~~~~~~~~~~~~~

The detector slope depends on the constellation energy Es (the AGC holds
mag2(y_on) near Es 2^18) and on the roll-off. Per symbol of timing error the
mean of e is about 8 Es Kf, where Kf is 0.33, 0.43, 0.51 and 0.72 for banks 0
to 3. With s = ``tim_step`` / 2^24 the proportional gain per symbol is
Kp = Es Kf 2^(-5 - kp) / s and the integral gain is Ki = Kp 2^(kp - ki).
Software sets a wide loop for acquisition and a narrow one for tracking:

* kp = round(log2(Es Kf / s)) + 3
* ki = kp + 8
* kp_lock = kp + 2
* ki_lock = kp_lock + 8

The acquisition loop has Kp near 2^-8 and a damping factor near 0.5, so it
absorbs a symbol-rate offset of 400 ppm within a few thousand symbols. The
tracking loop has a quarter of both gains. With half of both gains
(kp + 1 and kp + 9) the MER of 256-QAM at 7 MBd and 31.4 dB Es/N0 was
about 0.2 dB lower. A narrower tracking loop (kp + 3 and kp + 15) lost lock
at 256-QAM within 1,000 symbols of the lock in 3 of the 16 channels of the
CI case, because the MER fell from 28.6 to below 26 dB.
The integrator carries over when the channel enters or leaves LOCKED, so
the change of gains causes no step.

The following table gives kp and ki for s = 2 (Fs/Rs = 4). Each doubling of
s lowers every shift by one.

=========  ======  ======  ======  ======
QAM code   Bank 0  Bank 1  Bank 2  Bank 3
=========  ======  ======  ======  ======
0 (16)     4, 12   4, 12   4, 12   5, 13
1 (32)     5, 13   5, 13   5, 13   6, 14
2 (64)     6, 14   6, 14   6, 14   7, 15
3 (128)    7, 15   7, 15   7, 15   8, 16
4 (256)    8, 16   8, 16   8, 16   9, 17
=========  ======  ======  ======  ======

The reset value of TIM_GAIN (kp 8, ki 16, kp_lock 10, ki_lock 18) is the
preset of the reset mode, 256-QAM on bank 0 at s = 2.

Interfaces
~~~~~~~~~~

The unit connects to the engine through the interfaces below.

============  ==========================  ========  =================================
Port          Interface                   Cycle     Content
============  ==========================  ========  =================================
``slot``      ``tqm_slot_if.dst``         0         slot descriptor
``seg``       ``tqm_seg_if.unit``         1, 38     loop state read data and write
``seg_line``  ``tqm_seg_if.unit``         18, 19    line read data and write
``win``       ``tqm_win_if.req``          3, 4      window offsets
``mixwin``    ``tqm_mixwin_if.dst``       9, 10     mixed windows
``interp``    ``tqm_pair_if.src``         19        (z_mid, z_on)
``mf``        ``tqm_pair_if.src``         26        (f_mid, f_on)
``gate``      ``tqm_gate_if.dst``         24        freeze of the slot
``scaled``    ``tqm_pair_if.dst``         29        (y_mid, y_on)
``need``      ``tqm_need_if.src``         38        consumed and need
``met``       ``tqm_met_if.tim``          48        ``tim_freq``
``csr``       ``tqm_csr_if.tim``          static    ``mf_coef``
============  ==========================  ========  =================================

Pipeline
~~~~~~~~

The unit is a fixed-latency pipeline that accepts a slot every 4 cycles. The
following table gives the cycle after issue at which each step takes place.

======  ================================================================
Cycle   Step
======  ================================================================
0       descriptor registered, loop state read address
1       loop state data, reset values on ``init``, P_mid
2       P_on
3, 4    mid and on-time window requests
9, 10   mid and on-time windows enter the interpolator
17      line read address
18, 19  mid and on-time vectors enter the matched filter
19      interpolator pair to the AGC, line write
24      freeze decision registered
26      matched-filter pair to the AGC
29      scaled pair from the AGC, detector
33      integrator update
38      consumed and need, loop state write
48      ``met.tim_freq``
======  ================================================================

A stage holds at most one multiply or one add. The interpolator has three
multipliers per component (17 by 16 bits, signed by unsigned) used by the mid
window and by the on-time window one cycle apart. The matched filter has 12
multipliers per component (17 by 16 bits) used in the same way, so the 48
products of a symbol take 24 multipliers. The detector adds two 16 by 16
multipliers, 32 in all. The matched-filter sum is a tree of four adder
levels over the 12 products and the rounding constant.

A new slot enters every 4 cycles, so a value used n cycles after it arrives
passes through about n / 4 registers. The 736-bit line is therefore read
only in cycle 17 and written back in cycle 19. Its read data feeds the mid
vector in cycle 18, and one register keeps L[0] to L[21] for the on-time
vector and the write in cycle 19.
