Gain Control
------------

The gain control unit (``tqm_agc``) does two jobs for each symbol of a
channel. Ahead of the matched filter it measures the power of the
interpolant pair, keeps a short and a long average of the on-time power, and
raises the impulse and signal-loss flags that gate every update of the slot. Behind the matched
filter it scales both samples of the pair by the channel gain and moves the
gain so that the on-time output power settles at the constellation target
Es 2^18. The gain loop is fast enough to follow 120 Hz hum.

All powers below are unsigned integers. The constellation constants Es and
Es 2^18 are those of the constellation table at the start of this
specification, selected by ``cfg.mode.qam``. Codes 5 to 7 use the constants
of code 4.

Context
~~~~~~~

The unit keeps the fields below in its context segment. The store presents
them one cycle after ``TAgcRd`` (cycle 12) and the unit writes them back at
``TAgcWr`` (cycle 34). On a slot with ``init`` set the read data is ignored
and the reset values are used instead.

============  ====================  ===========================================  ==============
Field         Format                Meaning                                      Reset
============  ====================  ===========================================  ==============
``gain``      U6.18, 24 bits        gain accumulator G                           G0, Table below
``pshort``    unsigned 32           short power average Ps                       0
``plong``     unsigned 32           long power average Pl                        0
``armed``     unsigned 11           symbols since init, saturating at 1,024      0
``prev_on``   complex, signed 16    z_on of the previous symbol, o'              0
``corr``      complex, signed 32    band-edge correlation average Q              0
============  ====================  ===========================================  ==============

The packed struct ``agc_ctx_t`` of ``tqm_agc_pkg`` holds the fields in the
order ``gain``, ``pshort``, ``plong``, ``armed``, ``prev_on``, ``corr`` from
the most significant bit down, 195 bits in all (``AgcCtxW``).
A complex field holds its q component above its i component (``cplx_t``,
``corr_t``).

Power Detection
~~~~~~~~~~~~~~~

The detector works on the interpolant pair (z_mid, z_on) received at
``TInterp``. With the constants ShortShift = 2 and LongShift = 8 the unit
forms

* p = mag2(z_on) (exact, at most 2^31)
* q = max(mag2(z_mid), mag2(z_on)), the larger power of the pair
* Ps' = Ps + asr(p - Ps, 2)
* A = (``armed`` = 1024)
* impulse = A and (Ps' > Pl 2^imp or q > Pl 2^imp) and ``slot.mode.reseed``
  is low
* loss = A and 16 Ps' < Pl
* freeze = ``slot.mode.freeze`` or impulse

where imp is ``cfg.freeze.imp_shift``. The comparisons are exact, on the
full-precision products. Both averages stay within the range of their
inputs, so they fit their 32-bit fields without saturation.

The long average moves only when the slot is not frozen, and a reseed
request of the sequencer, sent when a freeze reaches its longest length,
replaces it with the short average:

* Pl' = Ps' when ``slot.mode.reseed`` is set
* Pl' = Pl + asr(p - Pl, 8) when freeze is low
* Pl' = Pl when freeze is high

The short average always moves, so an impulse flag clears as soon as the
burst has passed.

The test on q freezes the first symbol whose pair a burst reaches at the
threshold, where the short average needs up to six symbols to cross it. The
matched filter and the FFE delay a burst by several symbols on its way to
the gain error, the timing and carrier detectors and the equalizer error,
so those updates are held before the burst reaches them. Only the long
average and the band-edge correlation, which work on the pair, see the rise
of a burst below the threshold. The lead was settled on the bit-exact model
(``make model-burst``), with bursts of 20, 12 and 10 dB at 16-, 64- and
256-QAM and 1 and 7 MBd, each run against a twin without the burst. The
following table gives the sums over the 18 bursts.

==========================================  ==============  ==============
Measure                                     Ps' alone       Ps' or q
==========================================  ==============  ==============
Bursts that raise no impulse                3               0
Unfrozen symbols whose y the burst reached  23              9
Unfrozen symbols with a burst part at the   64              19
pair at or above the long average
==========================================  ==============  ==============

The 9 symbols of the right column fall in the bursts of 10 and 12 dB at
16-QAM, whose pair stays below the threshold for a few symbols. No impulse
was raised on the clean channels of the twins, ``hum_ci``,
``ser_qam16_2p86``, ``cable_cl2`` and ``phase_jump_fa`` with either test. The symbol counter counts every slot,
``armed``' = min(``armed`` + 1, 1024), so detection is armed from the
1,025th symbol after init on. The unit drives ``gate.freeze``,
``gate.impulse`` and ``gate.loss`` with ``gate.valid`` at ``TGate``.

Band-Edge Correlation
~~~~~~~~~~~~~~~~~~~~~

The unit correlates the pair (m, o) = (z_mid, z_on) received at ``TInterp``
with the on-time sample o' of the channel's previous symbol, read from
``prev_on``, and averages the result in ``corr`` (Q). z_mid lies half a
symbol after o' and half a symbol before o, so both products of c have a lag
of T/2:

* c = m conj(o') - o conj(m) (exact, 33 bits)
* c.i = m.i o'.i + m.q o'.q - o.i m.i - o.q m.q
* c.q = m.q o'.i - m.i o'.q - o.q m.i + o.i m.q
* r = sat(c, 32), each component
* Q' = Q + rnd(r - Q, 8) when freeze is low, with r - Q exact in 33 bits
* Q' = Q when freeze is high

Q' lies between Q and r, so it stays within 32 bits without a further limit.
The average must round half up. An arithmetic shift in its place would pull
each component of Q by 127.5 LSB towards minus infinity, a fixed vector that
does not turn with the offset and that would decide the check at low input
levels. For the same reason c is not rounded ahead of the average, so that
its mean is still resolved at the lowest input level that the gain control
accepts.

The on-time sample is stored on every symbol, frozen or not (``prev_on``' =
o), so that the symbol after a freeze correlates with its true predecessor.
The unit reports Q' at ``TMet`` as ``met.band_corr``, and the sequencer makes
the Band-Edge Check of the Recovery chapter.

Scaling
~~~~~~~

The 16 upper bits of the accumulator form the gain in U6.10,
g = floor(G / 2^8), so 1.0 is 1,024. Every component of both matched-filter
outputs f_mid and f_on, received at ``TMf``, is scaled by the gain read from
the context (before this symbol's update):

* y = rsat(g f, 10, 16)

The unit returns the pair (y_mid, y_on) at ``TAgcOut``.

Gain Update
~~~~~~~~~~~

The relative power error of the on-time output is formed without a divide,
by a constant per constellation, Rq = round(2^19 / Es):

* pa = mag2(y_on) (exact)
* pn = min(rnd(pa, 12), 65535)
* e = sat(rnd(pn Rq, 14) - 2048, 16)

e is pa / (Es 2^18) - 1 in Q4.11, saturated at 32767. With
a = ``cfg.adapt.agc_shift`` the accumulator moves in proportion to the
gain, so the loop converges at the same rate from any level:

* G' = min(max(G - rnd(g e, a + 3), 256), 2^24 - 1) when freeze is low
* G' = G when freeze is high

The lower clamp keeps the gain above 1/1,024, from where the update can
still raise it.

The following table gives Rq and the reset value G0 for each constellation.
G0 = 256 round(1024 sqrt(Es / 10)) places a -12 dBFS RMS input within about
0.5 dB of the target, with the interpolator gain of 6 and the matched-filter
banks of the timing chapter.

=========  ====  ======  =======  ==========
Code       M     Rq      g0       G0
=========  ====  ======  =======  ==========
0          16    52429   1024     262144
1          32    26214   1448     370688
2          64    12483   2099     537344
3          128   6394    2932     750592
4          256   3084    4222     1080832
=========  ====  ======  =======  ==========

Power Report
~~~~~~~~~~~~

The long average Pl' is reported at ``TMet`` as ``met.power`` on a base-2
log scale in U5.11. With k the position of the leading one of Pl' (bit 0 is
position 0) the report is

* power = 2048 k + floor(Pl' 2^11 / 2^k) - 2048 for Pl' > 0
* power = 0 for Pl' = 0

The fraction is the 11 bits that follow the leading one, zero-filled below
bit 0, with no table. A 6 dB step of the input moves the report by 4,096.

Step Presets
~~~~~~~~~~~~

The loop time constant is about 2^(a - 1) symbols. A smaller shift follows
hum more closely and converges sooner, and a larger shift lets less of the
symbol-to-symbol power spread into the gain. The following table gives the
recommended ``agc_shift`` and the expected behaviour for 256-QAM.

==========  ===========  ======================  ==================================
Shift       Symbol rate  Settling from -10 dB    Residual gain error with 6% hum
==========  ===========  ======================  ==================================
8           any          about 550 symbols       -34 dB of the signal
9           any          about 1,100 symbols     -36 dB at 1 MBd
10          1 to 7 MBd   about 2,200 symbols     -40 dB at 7 MBd
==========  ===========  ======================  ==================================

At 1 MBd and 31.4 dB Es/N0, shift 9 left the MER of 256-QAM about 0.5 dB
below that of shift 10, while shift 10 kept the MER cost of 6% hum within
0.3 dB. The reset value of ``agc_shift`` is 10.

Interfaces
~~~~~~~~~~

The unit connects to the engine through the interfaces below.

==========  ==========================  ========  =================================
Port        Interface                   Cycle     Content
==========  ==========================  ========  =================================
``slot``    ``tqm_slot_if.dst``         0         slot descriptor
``seg``     ``tqm_seg_if.unit``         13, 34    context read data and write
``interp``  ``tqm_pair_if.dst``         19        (z_mid, z_on)
``gate``    ``tqm_gate_if.src``         24        freeze, impulse and loss
``mf``      ``tqm_pair_if.dst``         26        (f_mid, f_on)
``scaled``  ``tqm_pair_if.src``         29        (y_mid, y_on)
``met``     ``tqm_met_if.agc``          48        ``power``, ``band_corr``
==========  ==========================  ========  =================================

Pipeline
~~~~~~~~

The unit is a fixed-latency pipeline that accepts a slot every 4 cycles. The
following table gives the cycle after issue at which each step takes place.

======  ================================================================
Cycle   Step
======  ================================================================
13      context data, reset values on ``init``
14      impulse threshold min(Pl 2^imp, 2^32 - 1)
17      Booth digits of o', signed for each component of c
19      both interpolants squared, Booth digits of m, pair held for the
        correlation
20      p and mag2(z_mid), the eight products of c in carry-save form
21      p - Ps and p - Pl, q against the threshold, products of each
        component of c compressed
22      Ps' and the updated Pl, c summed and limited to r
23      impulse, loss and freeze, r - Q
24      gate out, Pl', Q' with its rounding and the count
26      matched-filter pair multiplied by g, power report, Q' held for
        ``met``
29      scaled pair out, pn
30      pn Rq
31      e
32      g e
33      rnd(g e, a + 3)
34      G', context write with z_on of the symbol
48      ``met.power``, ``met.band_corr``
======  ================================================================
