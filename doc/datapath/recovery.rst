Recovery
--------

Three blocks of the carrier unit find and keep the carrier of a channel while
the main loop cannot: the frequency detector pulls the carrier in during blind
acquisition, the sweep control moves the coarse frequency through a list of
positions until the detector succeeds, and the phase-jump detector reports a
90-degree jump of the carrier phase while the channel is locked. Each block is
a fixed-latency pipeline that takes one symbol of one channel per slot. The
frequency and jump detectors keep no channel state of their own: the carrier
unit stores their state words in its context segment and passes them in and
out with every symbol. The sweep control keeps one entry per channel in flops,
because its position must survive the context init of a cold reacquisition.

The last sections give the recovery rules of the sequencer (WARM and COLD,
divergence, impulse freeze, band-edge check), which use these blocks.

The three blocks are built into the carrier unit, which the carrier chapter
describes, and are tested on their own (``dv/tb/rcv``) and inside the carrier
unit (``dv/tb/car``). The sequencer and the gain control implement the
recovery rules of this chapter, and the sequencer rules are tested on their
own (``dv/tb/sup``).

The operators of the Conventions section apply throughout. In addition,
``msb(x)`` is the position of the leading one of an unsigned x (bit 0 is
position 0), and msb(0) = 0. All comparisons are exact, on the full-precision
values.

Frequency Detector
~~~~~~~~~~~~~~~~~~

The detector (``tqm_car_fd``) works on the equalized sample y while the
equalizer runs CMA and the carrier loop runs in CAR_FD. Consecutive symbols of
a QAM signal are independent, so the plain product y(k) conj(y(k-1)) has zero
mean whatever the carrier offset. The detector therefore removes the data
first: the fourth power maps every point on the diagonals of the square grid
to the same phase, and a reduced constellation of points near the outer ring,
where such points dominate, keeps the self-noise low. The phase increment of
the fourth power between consecutive outer points is 4 times the carrier
rotation per symbol, which gives a pull-in range of +-1/8 cycle per symbol,
and the slicer is not needed. Before the fourth power, y is normalized to a
fixed level by a power average, using a shift and a 32-entry table instead of
a divide.

The following table gives the constants of each constellation. R_f is the
ring radius in grid units squared, T_f = round(R_f 2^24 / Es) is the same
radius in normalized units, g_f scales the detector to cycles per symbol and
K_f is the lock threshold. With C_f = \|mean of 1(\|a\|^2 > R_f) a^4\|^2 / Es^4
over all points a of the constellation, g_f = round(128 / (pi C_f)) and
K_f = round(2^18 C_f).

=========  ====  ====  ==========  =====  =======  ========  =================
Code       M     R_f   T_f         g_f    K_f      C_f       Points kept
=========  ====  ====  ==========  =====  =======  ========  =================
0          16    14    23488102    62     171993   0.6561    4 of 16
1          32    30    25165824    251    42469    0.1620    8 of 32
2          64    66    26364197    97     109629   0.4182    12 of 64
3          128   126   25779625    598    17858    0.0681    32 of 128
4          256   282   27830441    121    88413    0.3373    40 of 256
=========  ====  ====  ==========  =====  =======  ========  =================

Codes 5 to 7 use the constants of code 4.

State
^^^^^

The state word ``fd_state_t`` of ``tqm_rcv_pkg`` holds the fields below, from
the most significant bit down. The reset values apply after reset and on every
slot that clears the detector.

===========  ==================  ===========================================  =========
Field        Format              Meaning                                      Reset
===========  ==================  ===========================================  =========
``wprev``    complex, 2 x 16     fourth power w of the previous symbol        0
``pfreq``    signed 16           pending frequency term dn                    0
``pcoh``     signed 16           pending coherence term cn                    0
``power``    unsigned 32         power average P of y                         2^24
``gain``     unsigned 15         normalization gain r                         32268
``shift``    unsigned 5          normalization shift s                        15
``freq``     signed 24           frequency average F, cycles/symbol 2^-16     0
``coh``      signed 26           coherence average C                          0
``count``    unsigned 11         lock run count N                             0
===========  ==================  ===========================================  =========

The word is 177 bits wide (``FdStateW``). The products dn and cn of a symbol
enter the averages in the next symbol of the channel, which keeps the pipeline
within the slot.

Update
^^^^^^

The block takes the state, y, ``qam`` and two controls. ``clear`` is high on a
slot with ``init`` set or a carrier mode other than CAR_FD, and ``hold`` is
``gate.freeze`` of the slot.

* With ``clear`` high, the next state is the reset state, and both outputs
  are 0.
* Otherwise with ``hold`` high, the next state equals the state, ``fd_err`` =
  sat(F, 16) and ``fd_lock`` = (N = 1024).
* Otherwise the state is updated as follows.

The sample is normalized with the stored gain and shift, so that its RMS
level is close to 2^12:

  u = rsat(r y, s, 16) per component

  v.i = rsat(u.i^2 - u.q^2, 12, 16),   v.q = rsat(u.i u.q, 11, 16)

  outer = (mag2(u) >= T_f)

  w.i = rsat(v.i^2 - v.q^2, 13, 16),   w.q = rsat(v.i v.q, 12, 16) when outer

  w = 0 when outer is low

so v = u^2 / 2^12 and w = v^2 / 2^13. The correlation with the previous
symbol is

  dn = rsat(w.q wprev.i - w.i wprev.q, 12, 16)

  cn = rsat(w.i wprev.i + w.q wprev.q, 12, 16)

where dn is the imaginary part and cn the real part of w conj(wprev). The
averages take the pending terms of the previous symbol:

  F' = F - asr(F, 4) + asr(pfreq g_f, 8)

  C' = C - asr(C, 10) + pcoh

  N' = min(N + 1, 1024) when C' > K_f, and N' = 0 otherwise

The power average and the normalization of the next symbol follow from y:

  P' = P + asr(mag2(y) - P, 6)

  L = msb(P'),   f = floor(P' 2^4 / 2^L) - 16

  r' = RSQ[16 (L mod 2) + f],   s' = floor(L / 2) + 3

so f is the four bits below the leading one (zero-filled below bit 0), and
f = 0 for P' = 0. The
table holds RSQ[16 h + f] = round(2^15 / sqrt((1 + (f + 1/2) / 16) 2^h)) and
is listed below by row h.

=====  ==========================================================================
h      RSQ[16 h] to RSQ[16 h + 15]
=====  ==========================================================================
0      32268 31332 30474 29682 28949 28268 27632 27038
       26481 25956 25462 24994 24552 24132 23733 23354
1      22817 22155 21548 20988 20470 19988 19539 19119
       18725 18354 18004 17674 17361 17064 16782 16514
=====  ==========================================================================

The next state is ``wprev`` = w, ``pfreq`` = dn, ``pcoh`` = cn, ``power`` =
P', ``gain`` = r', ``shift`` = s', ``freq`` = F', ``coh`` = C' and ``count`` =
N'. The outputs are ``fd_err`` = sat(F', 16) and ``fd_lock`` = (N' = 1024).

Scale and Lock
^^^^^^^^^^^^^^

With the carrier rotating by df cycles per symbol (positive for a
counterclockwise rotation of y), the mean of dn is 2^10 C_f sin(8 pi df), so
``fd_err`` is df in cycles per symbol at 2^-16 for a small df. It is
equally available as the ``freq`` field of the state read at the channel's
next slot. The carrier loop takes it as described under Frequency Aid below.
The detector gain falls to zero at df = +-1/8 and points the other way beyond,
and df = +-1/4 is a stable false lock point, which the band-edge check of the
sequencer rejects.

The mean of cn is 2^10 C_f cos(8 pi df), and C settles at 1,024 times that.
K_f is a quarter of the value at df = 0, so ``fd_lock`` rises when C stays
above a quarter of its locked value (\|df\| below about 1/19 for a clean
signal) for 1,024 symbols, and falls with the first symbol below. The
quarter keeps the self-noise of the 1,024-symbol average at 256-QAM (about
an eighth of the locked value) well clear of the threshold. Without a fourth-power line
(noise, or an equalizer far from convergence) C stays near 0. The cross
constellations have a weak line (C_f of 0.16 and 0.07), so their detector is
noisier and locks later than that of the square ones.

Frequency Aid
^^^^^^^^^^^^^

In ACQUIRE the carrier loop adds the detector output to its integrator, next
to the reduced phase detector of the carrier chapter. The aid is taken from
the state word read at TCarRd, that is from the ``freq`` field F and the
``coh`` field C of the channel's previous symbol:

  I2 = swrap(I1 + rnd(256 ki_mant pd, ki_shift) + sat(F, 16) 2^(16 - a_f), 32)

while C < K_f, and without the F term from then on. The aid shift a_f is
10 for 16- and 64-QAM and 11 for 256-QAM. An integrator in cycles per
symbol at 2^-32 then moves by df 2^-a_f per symbol, a time constant of
1,024 or 2,048 symbols against the 16-symbol average of F, so the aid is
stable. C passes K_f at offsets below about 1/19 of the symbol rate as soon
as the equalizer has formed the fourth-power line, so at the offset of up
to 2% of the symbol rate that the sweep leaves, the aid acts only while the
line forms and the carrier loop must pull in the rest on its own.

The aid is withheld near lock because the detector is a poor fine
estimator. With the aid closed on a clean 256-QAM signal at 31.4 dB, the
frequency error has a standard deviation of 0.0045 cycles per symbol at
a_f = 10, far beyond what the decision-directed loop pulls in. The limit
lies at a quarter of the clean value of C, where ``fd_lock`` also counts,
because the ring test drops points near the ring after the normalization
(which is accurate to 3% in power) and C settles near 0.6 of its tabled
value. With a limit of 3 K_f and a_f = 10 the aid never ended at zero
offset, and only 4 of the 16 channels of the 256-QAM CI case locked within
its 8,000 symbols. The longer time constant at 256-QAM halves the frequency
noise that the aid adds before C has risen.

At 32- and 128-QAM the detector takes no part in acquisition: the loop
gets no aid and the hand-over does not wait for ``fd_lock``. The
fourth-power line of the cross constellations is so weak (C_f of 0.16 and
0.07) that at the lock MER the self-noise of C over 1,024 symbols exceeds
its mean, at every choice of the ring. ``fd_lock`` then comes at random,
and the aid, which never ends, drives the frequency off at zero offset.
The detector still runs in CAR_FD, and its ``fd_lock`` still steps the
dwell count of the sweep.

Pipeline
^^^^^^^^

The block accepts a symbol every cycle at most and returns the next state,
``fd_err`` and ``fd_lock`` LFd = 9 cycles after the input strobe. Started with
y at TY, it finishes at cycle 52, and the CAR write at TCarWr takes the next
state in that cycle.

The stages are listed below. A stage holds either the partial products of a
multiply, taken from Booth digits recoded in the stage before, or one
carry-propagate add with its limit, never both. A difference of two products
is summed in one carry-save tree, with the subtracted product formed from
digits whose signs are flipped.

=====  ================================================================
Stage  Work
=====  ================================================================
1      squares of y, gain products of the normalization, pending terms
2      power and frequency averages, rounded normalization sums
3      power error, lock count, shift and limit of u, digits of u
4      trees of u.i^2 - u.q^2 and u.i u.q, power update
5      adds and limits of v, digits of v, tree of mag2(u) - T_f, next
       normalization
6      trees of v.i^2 - v.q^2 and v.i v.q, add of the ring test
7      adds and limits of w, digits of the stored ``wprev``
8      trees of the correlation of w with ``wprev``
9      adds and limits of dn and cn, next state
=====  ================================================================

Sweep Control
~~~~~~~~~~~~~

The sweep control (``tqm_car_sweep``) holds one entry per channel in flops.
The entry is written at a fixed cycle of the slot at the row of the slot's
channel, and is reset by ``rst_n`` and by the channel's ``mode.restart``
pulse. A context init does not touch it, so a cold reacquisition resumes at
the next position and never restarts the sweep from zero.

Positions
^^^^^^^^^

Position p (0 to 31) has the offset n(p) s in cycles per symbol, with the
step s = ``cfg.sweep.step`` and

  n(p) = (p + 1) / 2 for odd p,   n(p) = -p / 2 for even p

so the positions visit 0, +s, -s, +2s, -2s and so on. A pass ends at the last
position whose offset magnitude does not exceed the range R =
``cfg.sweep.range``, or at p = 31, and the next pass starts again at p = 0.
With s = 0 every position has offset 0, and with R < s the sweep stays at
position 0.

The sweep fields are used in cycles per symbol, not in the units of the
shared package. The following table gives their units.

==================  ====================================================
Field               Unit
==================  ====================================================
``step``            cycles per symbol at 2^-16, unsigned
``range``           cycles per symbol at 2^-16, unsigned
``dwell``           16 symbols
==================  ====================================================

The entry holds the offset o of the position (signed 17 bits, cycles per
symbol at 2^-16), and the output for the coarse mixer is

  sweep_off = rsat(o ``cfg.rate_ratio``, 8, 24)

in cycles per input sample at 2^-24, the unit of the coarse frequency. The
carrier adds it to the mixer frequency, so that the ``coarse.freq`` word of
the carrier chapter becomes

  ``coarse.freq`` = swrap(rnd(F1, 8) + sweep_off, 24)

and the context words and the saved frequency exclude the sweep offset.

Entry
^^^^^

The following table lists the fields of the entry ``sweep_entry_t``.

===========  ================  ==============================================  =====
Field        Format            Meaning                                         Reset
===========  ================  ==============================================  =====
``skip``     32 bits           bit p set: skip position p on its next visit    0
``count``    unsigned 22       dwell count D                                   0
``offset``   signed 17         offset o of the position                        0
``pos``      unsigned 5        position p                                      0
``pass``     1                 the position was entered with its skip bit set  0
``good``     1                 LOCKED was reached at this position             0
``seen``     1                 ``fd_lock`` was seen at this position           0
===========  ================  ==============================================  =====

Update
^^^^^^

The block takes the channel, the sequencer state of the symbol
(``slot.mode.state``), ``fd_lock``, ``hold`` = ``gate.freeze`` of the slot
and the sweep configuration. With the
entry of the channel read at the input, the update is:

* ``good`` is set when the state is LOCKED.
* In ACQUIRE on a symbol that is not frozen (``hold`` low), ``seen`` is
  set when ``fd_lock`` is high, and D' = D + 1 with ``fd_lock`` high and
  D' = D + 2 with it low. D and ``seen`` are kept on a frozen symbol and in
  every other state.
* The block reports ``expired`` = (state is ACQUIRE and ``dwell`` is not 0
  and D' >= 32 ``dwell``), and the sequencer then leads ACQUIRE to COLD.
* The position advances when the state is COLD or when ``pass`` is set.
  The state is that of the symbol, so the advance falls in the COLD slot
  itself and not in the slot that decides on COLD.

A position is therefore left after 16 ``dwell`` unfrozen symbols of
acquisition without ``fd_lock``, or after at most 32 ``dwell`` with it, and
always through COLD, so the next position starts with the coarse frequency
and the loop integrator at 0. Without that context init, the frequency the
aid had reached at one position (up to a quarter cycle at a false lock)
carries over to the next, and offsets of 18% were never found. On an
advance:

1. The skip bit of the old position p is set when ``seen`` is set and
   ``good`` is clear.
2. The candidate is p + 1 with the offset c = \|o\| + s for even p and
   c = -o for odd p. When p = 31, or \|c\| > R, the candidate is p = 0 with
   c = 0.
3. ``pass`` takes the candidate's skip bit, and that bit is cleared.
4. ``pos`` and ``offset`` take the candidate, and D, ``seen`` and ``good``
   are cleared.

A skipped position is thus held for one symbol and left at the next, which
needs no search over the skip bits. The output ``sweep_off`` is formed from
the offset after the update.

Pipeline
^^^^^^^^

The entry is read in the cycle of the input strobe and written at the end of
the second cycle after it, so a read from the third cycle on sees the update.
``sweep_off`` is valid LSweep = 5 cycles after the strobe. The carrier
starts the block with the ``fd_lock`` of the state read at TCarRd, which is
that of the channel's previous symbol.

Default Sweep
^^^^^^^^^^^^^

The step is 4% of the symbol rate and the range 16%, so the positions at
0, +-4, +-8, +-12 and +-16% leave at most 2% of the symbol rate at any
offset within +-18%. The frequency aid ends before it has pulled in that residual
(see Frequency Aid), so the carrier loop must pull in up to 2% on its own.
The following table gives the defaults.

==========  ============  ==================================================
Field       Default       Value
==========  ============  ==================================================
``step``    2621          0.04 cycles per symbol
``range``   10486         0.16 cycles per symbol, 9 positions per pass
``dwell``   512           8,192 symbols without ``fd_lock``
==========  ============  ==================================================

The dwell count leaves a position after 8,192 symbols of ACQUIRE without
``fd_lock`` and after 16,384 symbols with it, so ACQUIRE lasts at most
16,384 symbols at a position. A failed position costs at most that, plus a
TRACK timeout of 8,192 symbols and the COLD slot, 24,577 symbols in all (a
position left by dwell expiry costs at most 16,385). A right position is
one from which the carrier loop pulls in the residual offset. There the
hand-over comes within the same 16,384 symbols, and TRACK reaches LOCKED
within its timeout. The worst cases are:

* \|offset\| <= 5%, with a right position among the first three (0, +4,
  -4%): 2 x 24,577 + 16,384 + 8,192 = 73,730 symbols, within 100,000.
* \|offset\| <= 18%, with a right position among the first nine:
  8 x 24,577 + 16,384 + 8,192 = 221,192 symbols, within 400,000.

A skip bit only shortens a later pass, so neither bound depends on it.
The loop on its own pulls in about 1% of the symbol rate at 32-QAM and
0.25% at 128-QAM, and at 256-QAM it misses part of the channels at +-2.5%
and +-5% (Pull-in Results in the verification plan). An offset beyond the
loop's pull-in from every position has no right position, and no lock time
bound holds for it.

Phase-Jump Detector
~~~~~~~~~~~~~~~~~~~

The jump detector (``tqm_car_jump``) works on the slicer error e and the raw
phase error pd of the carrier chapter while the channel is LOCKED. A
90-degree jump of the carrier leaves the decisions turned by a quarter and
the smoothed error at rest, because the constellation is symmetric under
that turn. Only the symbols whose matched-filter and FFE span contains the
jump carry it. Each of them holds its own symbol turned part way plus cross
terms of its neighbours, so their slicer errors rise together over four to
eight symbols. The detector finds that burst as the error energy of a
six-symbol window against the running mean of the energy that has left the
window.

A symbol with a part F of its filtered energy after a +90-degree jump is
turned by θ = atan(F / (1 - F)). The same sample is the symbol of the new
frame turned back by 90 - θ, so one symbol does not show the direction, and
only the order of the turned symbols does. Since pd = imag(e conj(a)) / 16 for the decision
a, pd is the turn of a symbol against its own decision. A jump that falls
between two symbol instants turns the earlier symbol forward in the old
frame and the later one backward in the new frame, and the two largest
energies of the window then lie on adjacent symbols whose pd have opposite
signs. pd follows the turn only while the turned point stays inside its
decision cell, so the pair must also hold most of the window energy and
stay below one squared grid unit. The detector gives the direction from the
sign of the older pd in that case only, and marks it with
``phase_dir_valid``. A jump close to a symbol instant turns one symbol by
about 45 degrees and its neighbours by a few degrees only, so no pair is
found and the direction is not given.

State
^^^^^

The state word ``jump_state_t`` holds the fields below, from the most
significant bit down. All fields are 0 after reset and on a cleared slot.

==========  ==================  ==============================================
Field       Format              Meaning
==========  ==================  ==============================================
``x``       6 x signed 12       narrowed phase errors, x[0] newest
``u``       6 x unsigned 20     error energies, u[0] newest
``mag``     unsigned 28         running mean M of u, 8 fraction bits
``turn``    unsigned 20         running mean A of \|x\|, 8 fraction bits
``peak``    unsigned 22         largest window energy P of the watch
``up``      1 bit               direction at P
``valid``   1 bit               direction found at P
``watch``   unsigned 3          watch count W
``hold``    unsigned 5          hold-off count H
``fill``    unsigned 11         active symbols since clear, up to 1,024
==========  ==================  ==============================================

The word is 283 bits wide (``JumpStateW``). x[0] and u[0] are in the least
significant bits of their fields.

Update
^^^^^^

The block takes the state, pd, e and ``qam``. ``clear`` is high on a slot
with ``init`` set, a carrier mode other than CAR_DD or a sequencer state
other than LOCKED, and ``hold`` is ``gate.freeze``. A cleared slot returns
the reset state, a held slot returns the state unchanged, and neither
reports a jump. Otherwise the symbol gives

  x = rsat(pd, 2, 12),   a = rsat(e.i, 2, 12),   b = rsat(e.q, 2, 12)

  u = (a\ :sup:`2` + b\ :sup:`2`) >> 4

The window holds the new symbol and the five newest stored ones, w[0] = u
and w[i] = u[i - 1], z[0] = x and z[i] = x[i - 1] for i = 1 to 5. The
oldest stored symbol leaves the window and enters the means:

  S = w[0] + w[1] + w[2] + w[3] + w[4] + w[5]

  M' = M + asr(256 u[5] - M, 8)

  A' = A + asr(256 \|x[5]\| - A, 8)

  fill' = min(fill + 1, 1024)

so the burst does not raise its own threshold. The pair is found from the
two largest energies of the window. i0 is the index of the largest w[i]
and i1 the index of the largest w[i] with i other than i0, each the
smallest index among equal values. With o = max(i0, i1) and
n = min(i0, i1), the older and the newer symbol of the two,

  pair = (o = n + 1) and (w[i0] < 1024) and (3 (w[i0] + w[i1]) > 2 S) and
  (z[o] z[n] < 0) and (256 \|z[o]\| > 2 A') and (256 \|z[n]\| > 2 A') and
  (``qam`` is 16- or 64-QAM)

  dir = pair and (z[o] > 0)

The watch starts when

  (W = 0) and (H = 0) and (fill' = 1024) and (256 S > K M') and (S > 256)

with the factor K of the Thresholds table, and then W' = 6, P' = S, ``up``' = dir and ``valid``' = pair. While W > 0,
W' = W - 1, and P' = S, ``up``' = dir and ``valid``' = pair when S > P. A
jump is reported in the symbol with W = 1:

  ``phase_jump`` = (W = 1)

  ``phase_dir`` = ``phase_jump`` and ``up``'

  ``phase_dir_valid`` = ``phase_jump`` and ``valid``'

so ``phase_dir`` is 1 for +90 degrees, and both are 0 without a jump or
without a valid direction. The hold-off is H' = 16 after a report and
max(H - 1, 0) otherwise. Finally the new x and u enter the stored words
(x'[0] = x, x'[i] = x[i - 1], and the same for u), and x[5] and u[5] are
dropped.

Thresholds
^^^^^^^^^^

The following table gives the factor K of each constellation. Codes 5 to 7
use the factor of code 4.

=========  ====  ====
Code       M     K
=========  ====  ====
0          16    28
1          32    36
2          64    36
3          128   29
4          256   29
=========  ====  ====

The test 256 S > K M' asks for a six-symbol energy above K times the mean
energy of one symbol, 4.7 times its own mean for K = 28. The mean settles
within the 1,024 symbols of the fill (to 98%). At 256-QAM the slicer error
of a turned symbol is bounded by its decision cell, and the burst of a jump
reaches only 13 to 40 times the mean, so K stays close to the noise there.
At 16- and 64-QAM the burst of most jumps reaches 30 to 150 times the mean.

The false alarms seen during the choice of these values were all clusters
of noise peaks of 5 to 12 times the mean within the window, with no decision
error and no turn of the decisions before and after the report. A factor of 26
gave one at 64-QAM in ``phase_jump_fa31`` and one at 256-QAM in
``phase_jump_frac`` in the floating-point receiver. On the bit-exact model,
K = 28 with a floor of 64 gave one at 16-QAM in ``phase_jump_fa31`` and
eight at 16- and 64-QAM in the pull-in runs, and K = 32 at 64-QAM left two
of them. At
a high MER the mean is small, and such a cluster of 16-QAM carries about a
fifth of a squared grid unit, which the floor of 256 (a quarter) removes.
At 64-QAM the factor of 36 removes the rest. At 256-QAM, K = 28 gave one
report in ``mer256``, a window of 28.5 times the mean without a decision
error, which K = 29 removes at the cost of 2 of the 45 jumps that K = 28
reported on the model. The factors of the cross constellations follow their
square neighbours and were not measured.

A pd of either sign above twice the mean of \|x\| is taken as a turn. The
pair must hold two thirds of the window energy, because a jump at a symbol
instant at 16-QAM and 25 dB spreads its energy over four symbols, and the
two largest of them then gave two wrong directions on the model. The
energy of each symbol of the pair must stay below 1,024, an error of one
grid unit, because a larger turn carries the point across its decision cell
and the sign of pd no longer follows the turn. The direction is left out
at 32-, 128- and 256-QAM, where a turn of 20 to 70 degrees carries even a
corner point across several cells.

Limits
^^^^^^

A jump that falls near the middle between two symbol instants turns both
neighbours by a few degrees only, and a jump near a symbol instant at
256-QAM spreads a cell-bounded error over about eight symbols. Part of
these jumps stays below a threshold that keeps the noise of the clean runs
out. The direction is given for a small part of the jumps, all of them at
16-QAM in the runs below.

The rule was measured over the locked symbols of ``phase_jump_ci``,
``phase_jump_frac_ci``, ``phase_jump_p90``, ``phase_jump_m90`` and
``phase_jump_frac`` (jumps on symbol instants and at random fractions of a
symbol, 16-QAM at 25 and 31.4 dB, 64- and 256-QAM at 31.4 dB), and over
``phase_jump_fa`` and ``phase_jump_fa31`` without jumps (residual FM of
100 kHz peak to peak). A jump counts as reported when a report follows it
within 64 symbols, and every other report is a false alarm. The following
table gives the results of the floating-point receiver (``make
jump-study``) and of the bit-exact model (``make model-jump``).

=======================================  ==============  ==============  ==============
Measure                                  16-QAM          64-QAM          256-QAM
=======================================  ==============  ==============  ==============
Jumps reported, receiver                 39 of 39        20 of 23        41 of 59
Jumps reported, model                    38 of 39        24 of 26        43 of 65
Directions given and right, receiver     6 of 6          none given      none given
Directions given and right, model        6 of 6          none given      none given
False alarms, receiver                   0 in 638,443    0 in 512,546    0 in 681,087
False alarms, model                      0 in 647,656    0 in 555,551    0 in 748,665
=======================================  ==============  ==============  ==============

The model was also run over the cases of ``make model-long``, none of
which holds a jump. The pull-in runs (``pullin5``, ``pullin18``,
``pullin5_all_*`` and ``pullin18_all_*``) and the FM runs (``fm100k_1mbd``
and ``fm100k_7mbd``) gave no report in 12,258,937 locked symbols, 3,976,862
of them at 256-QAM and 5,775,040 at 64-QAM. ``mer256`` gave none either.
The one report of the set came at the start of the 10 us dropout of the
64-QAM channel of ``dropout``, where the signal vanishes and returns with a
new carrier phase, a few symbols before the loss of lock is declared.

Pipeline
^^^^^^^^

The block returns the next state, ``phase_jump``, ``phase_dir`` and
``phase_dir_valid`` LJump = 5 cycles after the input strobe. The slicer
error is taken with its own strobe at TSlc, two cycles ahead of pd, and its
energy is ready for the second stage. The output registers drive the write
data of the carrier segment at TCarWr.

Sequencer Recovery
~~~~~~~~~~~~~~~~~~

The sequencer enters WARM and COLD as described below. The state tables of
the sequencer chapter give the modes and exits of every state, and this
section gives the reasons for the rules.

Hand-Over and Tracking
^^^^^^^^^^^^^^^^^^^^^^

The ``timer`` field counts the symbols spent in ACQUIRE as well as in TRACK
and WARM, and ``below`` is no longer used. Every test of a count in this
chapter uses the new count t = ``timer`` + 1 of the symbol. ACQUIRE leads to
TRACK when ``fd_lock`` is set, t >= 2048 and the last MER window reached the
lock MER less 3 dB (``mer_db`` >= ``lock_mer`` - 768). At 32- and 128-QAM
``fd_lock`` is not required (see Frequency Aid). The detector lock alone
says only that the frequency is close. The MER window says that the
reduced loop holds the phase and that CMA has opened the eye far enough for
decision-directed LMS, which at 256-QAM otherwise settles near 22 dB and
never reaches the lock MER. A short error below its level cannot serve
instead, because its 32-symbol average follows the jitter of the reduced
loop. From t = 2048 on, ACQUIRE runs CMA at half of the preset step,
which lifts the CMA output at 256-QAM above the hand-over level of
24 dB. With the smaller step from t = 4096, 4 of the 16 channels of the
256-QAM CI case did not lock within its 8,000 symbols, against 2 with the
step change at t = 2048.

TRACK runs LMS on the FFE and the DFE from its first symbol, and the DFE
keeps the taps that it learned blind in ACQUIRE. At t = 3000 the FFE and DFE
step shifts grow by 1, half of the preset step, and they keep that value in
LOCKED and WARM. With an increase of 2, a quarter of the step, the MER of 256-QAM at
7 MBd and 31.4 dB Es/N0 was about 0.3 dB lower over symbols 5,000 to 10,000
of a channel that locked near symbol 3,000. The sequencer signals the smaller step with the ``fine`` bit of the
mode, which covers the CMA step of ACQUIRE as well. The equalizer applies
the ``fine`` bit of the symbol whose error it applies, in the same way as
the update mode. A lock window may include symbols of ACQUIRE, because the
reduced loop already holds the phase at the hand-over. A window that ends
in TRACK below the lock MER with t >= 3072 (4096 at 256-QAM) leads back to
ACQUIRE, as the sequencer chapter describes.

Carrier Loop Gains
^^^^^^^^^^^^^^^^^^

``cfg.car_gain`` holds the preset for w_n T = 0.015 of the carrier chapter.
The carrier unit changes its shifts by the state and the carrier mode of
the slot. The following table gives the amounts added to ``kp_shift`` and
``ki_shift``. The mantissas are used as programmed.

===================================  ==============  ==============  =========
Slot                                 ``kp_shift``    ``ki_shift``    w_n T
===================================  ==============  ==============  =========
CAR_FD at 128-QAM                    +2              +4              0.0038
CAR_FD at every other constellation  0               0               0.015
CAR_DD in TRACK                      0               0               0.015
CAR_DD in LOCKED and WARM            -1              -2              0.03
===================================  ==============  ==============  =========

The shifts are limited at 0. Halving the proportional shift and quartering
the integral one doubles w_n T and keeps the damping, and the mantissas lie
within 2% of those of the preset for 0.03 of the carrier table. The loop is
of second order in ACQUIRE and TRACK, and of third order in LOCKED and WARM,
through the slope S of the DCO Slope section. A third-order loop turns unstable at the low
detector gain of an equalizer that is not yet converged, and a second-order
loop of w_n T = 0.03 or more in TRACK wanders off at 256-QAM through
decision noise.

At 128-QAM the reduced detector picks points 12.5 degrees off the diagonal,
and every kept point moves the phase by a large, data-dependent step. At
w_n T = 0.015 the output then reads near the MER of an output without phase
structure (20.9 dB) and never reaches the hand-over level. The narrow loop
lifts it to about 22.4 dB. At 256-QAM a narrower loop loses the phase to
the frequency aid at zero offset, and at 32-QAM it has a stable false lock
at 45 degrees.

WARM and COLD
^^^^^^^^^^^^^

Loss of lock in LOCKED is ``err_short`` > ``loss_err`` or ``gate.loss``, as
before. It leads to WARM when ``mode.saved_valid`` of the channel is set
and to COLD otherwise. ``saved_valid`` is read after the update of the same
slot, so a save in the slot counts.

On entry to WARM the sequencer writes ``restore`` = 1 for the channel's next
symbol, which restores the saved coefficient row and the saved fine and
coarse frequency. The phase after a dropout is unknown, and a
decision-directed loop can settle at a false point at 256-QAM. For the
symbols with t < 512 WARM therefore holds the restored coefficients
(EQ_HOLD with the DFE on) and runs the carrier in CAR_FD without the
frequency aid, which applies in ACQUIRE only. From t = 512 it runs LMS with
the DFE at half of the preset step and the decision-directed loop.
WARM leads to LOCKED when ``mer_new`` is set, ``mer_db`` >= ``lock_mer``,
t >= 1536 and the band-edge check passes, so the closing window lies wholly
after the hand-over to LMS. It leads to COLD when a window ends below the
lock MER with t >= 2560, the second chance, or when ``track_timeout`` is not
zero and t reaches 256 ``track_timeout``. After a dropout with a new symbol
timing the restored coefficients can leave 256-QAM at 7 MBd near 22 dB for
the whole timeout, and the early exit cut the relock time of that channel
of the dropout case from 15,361 to 5,829 symbols after the loss.

A symbol in COLD carries ``init`` (context unit), so every unit takes its
reset context and the saved-valid flag is cleared. The sweep control moves to
the next position in the same slot. The next state is always ACQUIRE.

A TRACK timeout and a band-edge reject lead to COLD instead of ACQUIRE, so
that the next attempt starts from a clean context at the next sweep
position.

Events and First Flag
^^^^^^^^^^^^^^^^^^^^^

The events of the sequencer chapter are raised on the following
transitions, whatever their cause. The following table lists them.

=================  ===========================================================
Event              Raised when
=================  ===========================================================
``ev_lock``        s' = LOCKED and s is not LOCKED
``ev_lock_loss``   s = LOCKED, s' is not LOCKED and the channel is enabled
``ev_warm``        s' = WARM and s is not WARM
``ev_cold``        s' = COLD and s is not COLD
``ev_diverge``     divergence decides s'
=================  ===========================================================

``first`` is written as 1 for the next symbol exactly when ``ev_lock_loss``
is raised, so it marks the first symbol after every loss of lock. A TRACK
timeout, a dwell expiry or a divergence outside LOCKED raises ``ev_cold``
but not ``first``, because no locked symbols preceded it. The phase-jump
and impulse events are not gated by the channel enable.

Divergence
^^^^^^^^^^

The equalizer is taken as diverged when one of the following holds for 256
consecutive symbols in ACQUIRE, TRACK, LOCKED or WARM:

* ``tap_energy`` > 16384 (an FFE and DFE energy of 4, 6 dB of gain)
* ``tap_energy`` < 256 (1/16, a collapsed FFE)
* ``cma_cost`` > 16384 (half the full scale of \|m\|)

A new context field ``div`` (unsigned 9 bits, saturating at 511) counts
the run. It carries across changes between ACQUIRE, TRACK, LOCKED and WARM,
and is 0 in OFF and COLD and on ``init``. Divergence (``div`` >= 256 after
the symbol's update) leads to COLD from every one of these states and takes
priority over every other exit, so ``save`` is 0 in that slot. Only a
disabled channel goes to OFF instead.
With the input held at the constellation level by the gain control, a
converged equalizer has a tap energy between 0.8 and 1.5 (3,300 to 6,100)
for the echoes of the cable channel, and a CMA cost below 6,000 at every
constellation. A blind start with the main tap at 1.0 gives a cost near 0.8
Es 64, at most 8,700 for 256-QAM. A diverging FFE saturates m, which drives
the cost towards 32,768 within about 50 symbols. A DFE recursion that runs
away in ACQUIRE is held by the limit K_q of its line entries and by the
saturation of the equalizer output, so it cannot wrap. It leaves the output
near full scale and the taps at ``dfe_limit``, and the CMA cost and the tap
energy then meet the test above, which sends the channel to COLD.

Loss of Lock Timing
^^^^^^^^^^^^^^^^^^^

A dropout of 10 us lasts 10 symbols at 1 MBd and 70 at 7 MBd. The short
power average of the gain control falls by 3/4 per symbol, so it is below
1/16 of the long average after 10 symbols, and ``gate.loss`` is raised
within 10 symbols of the dropout's start. Should the dropout be shorter than
that, ``err_short`` (time constant 32 symbols) rises past ``loss_err`` within
about 40 symbols. Loss of lock is thus declared well within the required
2,048 symbols.

A warm reacquisition needs 512 symbols in CAR_FD and one complete MER window
after them, at most 2,560 symbols with t >= 1536, which is well
within the required 20,000 symbols. A failed attempt ends at the latest
with the window that closes before t = 3584, and the cold reacquisition
that follows has the lock time bound of the sequencer chapter.

Impulse Freeze
^^^^^^^^^^^^^^

The hangover count H of the sequencer chapter is kept. A new context field
``frozen`` (unsigned 12 bits) counts the consecutive symbols with
``gate.freeze`` high and is cleared by a symbol with it low. When it reaches
``cfg.freeze.max_len``, the freeze ends:

* H' = 0 and ``frozen`` is cleared,
* the next symbol of the channel carries the reseed request to the gain
  control, which sets Pl' = Ps' in that slot and raises no impulse in it,
* the event ``impulse`` is not raised again for the same burst.

With ``max_len`` = 0 the freeze never ends on its count, and ``frozen``
saturates at 4095. In the reseed slot only the impulse is suppressed, and
the gain control still reports ``gate.loss``. A level step would otherwise
hold the channel frozen forever, because the
long average never moves during a freeze. The defaults are ``hangover`` =
48 symbols (the matched
filter, FFE and DFE spans) and ``max_len`` = 1024 symbols, which bridges a
100 us burst at 7 MBd (700 symbols) plus the hangover, and ends the freeze
of a level step within 1 ms at 1 MBd.

A frozen symbol is an erasure, and nothing that measures the channel counts
it. The slicer leaves it out of the short error average and the MER window,
so a window closes only after 1,024 unfrozen symbols. The sequencer count
``timer`` and the dwell count of the sweep control pause on it, so a burst
cannot time out a TRACK or WARM attempt, move the hand-over or the step
changes, or expire the dwell of the right sweep position. The longest
freeze bounds each pause to ``max_len`` symbols.

The loops coast through a freeze on their integrators. The timing NCO runs
at the frequency of its integrator without the proportional term (timing
chapter), and the DCO runs at the averaged frequency and slope of the
symbols before the freeze (DCO Slope below).

DCO Slope
^^^^^^^^^

Residual FM of 100 kHz peak to peak at 120 Hz has a largest slope of
50 kHz x 2 pi x 120 Hz = 37.7 MHz/s, 3.8 10^-5 cycles per symbol per symbol
at 1 MBd. A second-order loop at w_n T = 0.03 lags such a ramp by
2 pi 3.8 10^-5 / K_i = 0.27 rad, and held at a fixed frequency over a 44 us
freeze the DCO drifts by 0.036 cycles (13 degrees). Both lose lock at
256-QAM. The carrier loop therefore keeps a slope S (signed 24 bits, cycles
per symbol per symbol at 2^-32) in its context and feeds it back into the
integrator in LOCKED and WARM. With k = rnd(256 ki_mant pd, ki_shift), the
integral term of the carrier chapter:

  I2 = swrap(I1 + k + S, 32) and S' = sat(S + asr(k, 6), 24) on a CAR_DD
  slot of LOCKED or WARM that is not held

  S' = S on a held slot of LOCKED or WARM, where the DCO coasts as given
  below

  S' = 0 in every other slot, including the CAR_FD part of WARM

so the loop is of third order, with a third gain of K_i / 64. Its poles lie
within 0.993 of the origin at w_n T = 0.03, and the ramp error is 0. At
1 MBd the largest slope is 161,900 at 2^-32. The carrier unit takes LOCKED
and WARM from ``slot.mode.state``. The offload does not enter S, because S
is built from k alone.

A held slot coasts on two averages of S rather than on S itself, and on two
averages of the integrator rather than on the integrator itself. S carries
the noise of the phase detector, with a standard deviation of about 800 at
256-QAM and 31.4 dB Es/N0 in the model, and an error of the held slope
turns the DCO by N^2 / 2 times that error over N held symbols. For the 330
held symbols of a 40 us burst at 7 MBd, one standard deviation comes to
3.7 degrees. The integrator carries the same noise, which turns the DCO by
N times its error. The averages are kept in the context next to S:

  A1' = A1 + rnd(S - A1, 10) and A2' = A2 + rnd(A1 - A2, 10) on a CAR_DD
  slot of LOCKED or WARM that is not held, with S and A1 as read

  A1' = A1 and A2' = A2 on a held slot of LOCKED or WARM

  A1' = A2' = 0 in every other slot

The coast term is C = 2 A1 - A2 when \|S - (2 A1 - A2)\| < 4096, and C = S
otherwise. 2 A1 - A2 averages over about 1,024 symbols and follows a linear
change of S without lag. It cannot follow a step of the slope, such as a
frequency ramp that starts a few hundred symbols before the freeze, and it
then lies far from S, which is the better estimate. The limit of 4096 is
five standard deviations of S at 256-QAM. A single average of 256 symbols
would lag the slope of the FM above at 1 MBd by up to 31,000 near the peak
of the frequency. In the model, an error of 20,000 added to the coast term
took 5 of 8 channels of 256-QAM at 1 MBd out of lock after a 20 us burst,
and an error of 10,000 none. At 1,024 symbols the double average misses
the curvature of that FM by up to 37% of its peak slope, far beyond the
limit, so a 1 MBd channel under such FM coasts on S. At 7 MBd the same FM
is 49 times slower in symbols, and the error stays near 1%.

The DCO frequency is coasted in the same way. The averages V1 and V2 of the
integrator, with the offload taken out of them, follow it over about 1,024
symbols in the same slots as A1 and A2, and a held slot of LOCKED or WARM
moves both by C and runs the DCO at 2 V1 - V2:

  V1' = V1 + C, V2' = V2 + C and I2 = 2 V1' - V2' on a held slot of LOCKED
  or WARM

so the frequency of the first held symbol is the one settled before the
burst, and it moves on by C per held symbol. As with the slope, the
averages cannot follow a frequency ramp that starts a few hundred symbols
before the freeze, so the held slot coasts on I1 + C instead when
\|I1 - (2 V1 - V2)\| reaches 2^19. The largest difference at the first held
symbol of the bursts of ``make model-burst`` and ``impulse_ci`` was 185,010,
and a ramp of 5 10^-5 cycles per symbol per symbol that starts 200 symbols
before the freeze (the chirp of the carrier unit testbench) leaves the
averages about 4 10^6 behind. The carrier chapter gives the exact words.

The following table gives the channels of 256-QAM at 7 MBd without FM that
lost lock after a burst at 20 dB in the model, with the coast on S, on C over
256 symbols from the integrator, and on C and 2 V1 - V2 over 1,024 symbols.
The first two columns come from an earlier revision of the model. The last
two were measured with ``make model-burst`` on ``burst_coast7_40`` and
``burst_coast7`` (11 channels each, of which 10 lock before the 100 us
burst), where the earlier coast lost 1 and 6 channels.

==========  ==========  ==========  ==============
Burst       Coast on S  Coast on C  Coast on C, V
==========  ==========  ==========  ==============
40 us       5 of 14     0 of 14     0 of 11
100 us      11 of 11    6 of 11     0 of 10
==========  ==========  ==========  ==============

The phase error at the end of the 100 us freeze was up to 20 degrees with
the earlier coast, and every channel with more than 8 degrees lost lock.
With integrator averages over 256 symbols and the slope averages unchanged
5 of 10 lost lock, and with the slope averages over 1,024 symbols but no
integrator averages 4 of 10.

Band-Edge Check
^^^^^^^^^^^^^^^

At 16-QAM a carrier offset of +18% can read as -7% plus a quarter turn per
symbol. The fourth-power detector and the slicer cannot tell such a lock from
a true one, but the signal ahead of the matched filter can, because the
quarter turn is not removed there. Ahead of the matched filter the signal is
offset by the part of the loop frequency that the offload has not yet moved
to the coarse mixer. That part is the fine frequency I1 (``met.car_freq``) at
a true lock and I1 +- 1/4 at a quarter-turn lock.

The symbol-rate cyclic component of the signal lies only where its two band
edges overlap, in a band of width alpha Rs centred on the carrier. Its
correlation at a lag of tau turns by 2 pi fa tau / T, where fa is the
spectral offset of the signal in cycles per symbol. An estimate from samples
at T/2 is scaled by the cosine of the timing phase at the centre of each lag
product.

The check rests on the delay of the matched filter. Every bank has 24
symmetric taps at T/2 and delays the signal by 11.5 half-symbols, so once the
timing loop has locked on the matched-filter output, the interpolator samples
z_on and z_mid sit a quarter symbol either side of the pulse peaks. A product
of even lag, centred on a sample, vanishes there. A product of lag T/2,
centred between two samples, is at full strength, with a sign fixed by that
geometry. With a delay of a whole number of symbols the lag-T/2 products
would vanish instead.

The gain control therefore measures the lag-T/2 correlation as the average Q
of c = m conj(o') - o conj(m), as its Band-Edge Correlation section defines
(``met.band_corr``). The product m conj(o') is centred on a pulse peak and
o conj(m) midway between two, so their difference adds both in phase. The
angle of Q is pi fa, which is pi I1 at a true lock and lies a quarter of pi
(45 degrees) away at a quarter-turn lock.

From the metrics of the symbol the sequencer rounds pi I1 to 1/64 of a turn,

  k = asr(I1 + 2^26, 27)   (-16 to 16)

with I1 in two's complement at 2^-32 cycles per symbol and the sum formed
exactly in 33 bits. It takes C = round(256 cos(2 pi k / 64)) and
S = round(256 sin(2 pi k / 64)), and turns Q back by k/64 of a turn, exactly
in 42 bits:

  Vi = Q.i C + Q.q S,   Vq = Q.q C - Q.i S

  ``band`` = (256 \|Vq\| <= 106 Vi)

``band`` is set when Q turned back lies within 22.5 degrees of the positive
real axis (106/256 is tan 22.5 degrees to 0.04%). Q = 0 sets it, and any
other Q with Vi <= 0 clears it. The following table gives C and S for k from
0 to 16. For negative k, C(k) = C(-k) and S(k) = -S(-k).

=====  ====  ====  =====  ====  ====  =====  ====  ====
k      C     S     k      C     S     k      C     S
=====  ====  ====  =====  ====  ====  =====  ====  ====
0      256   0     6      213   142   12     98    237
1      255   25    7      198   162   13     74    245
2      251   50    8      181   181   14     50    251
3      245   74    9      162   198   15     25    255
4      237   98    10     142   213   16     0     256
5      226   121   11     121   226
=====  ====  ====  =====  ====  ====  =====  ====  ====

A true lock leaves Q turned back near the positive real axis, and a
quarter-turn lock leaves it 45 degrees away, 22.5 degrees outside the window.
The rounding of k moves the window by at most 1/128 of a turn.

An echo scales the correlation but hardly turns it, so an echo channel at a
true lock passes. A check on the power imbalance of the two band edges
cannot serve, because an echo within about a symbol of the main path tilts
the spectrum, and the imbalance then reads as a carrier offset. Under the
-13 dBc reflection of "Performance of a 256-QAM Demodulator/Equalizer in a
Cable Environment" (Table 3-5, 600 ns) and under a -8 dB half-symbol echo
such a check sent true locks to COLD, some for good. Its relative imbalance,
less the part expected from the fine frequency, read 0.34 to 0.45 on the
quarter-turn locks of the table below and 0.23 to 0.40 on echo channels at
zero offset, so no limit on it separates the two.

The sequencer keeps ``band`` in its context (0 on init), and the decision of
the channel's next symbol uses it. The rotation does not fit between the
metrics at TMet and the decision, and Q moves by 1/256 of its distance to r
per symbol, so the delay of one symbol costs nothing. TRACK and WARM go to
LOCKED only with ``band`` set. When the full lock condition of either state
holds with ``band`` clear, the next state is COLD.

The following table gives the behaviour found in runs of the model on 16-QAM
at 7 MBd and 25 dB Es/N0 with the sweep at position 0.

=========================  ========  ========  ==================================
Offset                     Roll-off  Offload   Result
=========================  ========  ========  ==================================
+18%                       0.18      on, off   stays in ACQUIRE near 11 dB
+13% to +17%               0.18      on, off   stays in ACQUIRE near 11 dB
+13% to +16%, -14%, -15%   0.25      on        stays in ACQUIRE near 11 dB
+13% to +16%, -14%, -15%   0.25      off       quarter-turn lock at 20 to 23 dB
+2% and +-10%              0.25      off       true lock
=========================  ========  ========  ==================================

The floating-point receiver, run with the sweep off and, for the cases of
the table, the offload off, logs angle(Q) / pi - I1 at every lock decision.
It lay between -0.017 and +0.017 cycles per symbol at every decision of the
true locks of the table, of the echo cases of the true-lock tests (the
-13 dBc reflection at four phases, 16- and 64-QAM from 1 to 7 MBd, and the
half-symbol echoes), and of a flat channel, and between 0.236 and 0.264 at
the 28 decisions on the quarter-turn locks, against the window of +-0.125.

With the offload on, the quarter-turn lock moves into the coarse mixer, and
the spectrum then lies Rs/4 off the matched filter. A linear equalizer of
any length is bounded near 11 dB there at a roll-off of 0.18, and the timing
detector loses the pair of band edges that it works on, so the channel never
reaches the hand-over. With the offload off (``offload_shift`` = 31, the
reset value), the matched filter sees the same spectrum for both locks, and
only the fine frequency tells them apart.

Interfaces
~~~~~~~~~~

The three blocks have flat ports, because the carrier unit wires them
internally. The following table lists the ports of each block besides
``clk`` and ``rst_n``.

===================  =========  =============================  ===================
Port                 Direction  Type                           Block
===================  =========  =============================  ===================
``in_valid``         in         logic                          all
``state_in``         in         ``fd_state_t``                 fd
``y``                in         ``cplx_t``                     fd
``qam``              in         ``qam_e``                      fd, jump
``clear``            in         logic                          fd, jump
``hold``             in         logic                          fd, jump, sweep
``out_valid``        out        logic                          all
``state_out``        out        ``fd_state_t``                 fd
``fd_err``           out        signed 16                      fd
``fd_lock``          out        logic                          fd
``ch``               in         ``logic [ChW-1:0]``            sweep
``sup_state``        in         ``sup_state_e``                sweep
``fd_lock``          in         logic                          sweep
``sweep``            in         ``cfg_sweep_t``                sweep
``rate_ratio``       in         16 bits                        sweep
``restart``          in         ``logic [NumCh-1:0]``          sweep
``sweep_off``        out        signed 24                      sweep
``expired``          out        logic                          sweep
``state_in``         in         ``jump_state_t``               jump
``pd``               in         signed 16                      jump
``err``              in         ``cplx_t``                     jump
``state_out``        out        ``jump_state_t``               jump
``phase_jump``       out        logic                          jump
``phase_dir``        out        logic                          jump
``phase_dir_valid``  out        logic                          jump
===================  =========  =============================  ===================

The sequencer rules need the following additions outside these blocks: a
``reseed`` bit of ``mode_t`` for the gain control, a ``fine`` bit of
``mode_t`` for the equalizer step, the ``band_corr`` field of the metric
interface, and the context fields ``div``, ``frozen`` and ``band`` of the
sequencer, ``prev_on`` and ``corr`` of the gain control, and
``slope``, ``slope_avg1`` and ``slope_avg2`` of the carrier loop. The
sequencer field ``below`` is no longer used.
