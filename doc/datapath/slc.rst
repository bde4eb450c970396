Slicer
------

The slicer (``tqm_slc``) takes the equalized and derotated sample y of a
symbol, decides the nearest point of the channel's constellation, and
returns the decision, the level indices, the 10-bit soft output and the
error y minus the decided point. It also keeps two error measures for the
sequencer: the MER of the last complete window of 1,024 symbols and a short
average of the error power.

Context
~~~~~~~

The unit keeps the fields below in its context segment. The store presents
them one cycle after ``TSlcRd`` (cycle 34) and the unit writes them back at
``TSlcWr`` (cycle 50). On a slot with ``init`` set the read data is ignored
and the reset values are used instead.

==========  ==================  ===========================================  ==============
Field       Format              Meaning                                      Reset
==========  ==================  ===========================================  ==============
``sum``     unsigned 32         error power sum S of the open window         0
``count``   unsigned 11         symbols n in the window, 0 to 1,024          0
``eshort``  unsigned 27         short error power average E, 5 fraction      2^27 - 1
                                bits
``mer``     U8.8 dB, 16 bits    MER of the last complete window              0
==========  ==================  ===========================================  ==============

The packed struct ``slc_ctx_t`` of ``tqm_slc_pkg`` holds the fields in the
order ``sum``, ``count``, ``eshort``, ``mer`` from the most significant bit
down, 86 bits in all (``SlcCtxW``).

Decision
~~~~~~~~

Each component of y (16 bits, received at ``TY``) is first sliced on the
square grid of L levels per axis, L as in the constellation table:

* a = min(max(2 asr(y, 10) + 1, -(L - 1)), L - 1)

so a value exactly on a threshold (a multiple of 1,024) goes to the upper
point, and y = 0 gives a = 1. For the square constellations this is the
decision.

The cross constellations remove the corners of the square grid. 32-QAM
(code 1, L = 6) removes the points with \|a.i\| = \|a.q\| = 5, and 128-QAM
(code 3, L = 12) removes the points with \|a.i\| >= 9 and \|a.q\| >= 9. With
c = 3 for 32-QAM and c = 7 for 128-QAM, a square decision that falls on a
removed point is moved as follows:

* if \|y.i\| > \|y.q\|, a.q is replaced by c with the sign of a.q
* if \|y.i\| < \|y.q\|, a.i is replaced by c with the sign of a.i
* if \|y.i\| = \|y.q\|, a.q is replaced when y.i >= 0 and a.i otherwise

The result is the nearest allowed point in the Euclidean distance. Among
equidistant points it is the one with the larger a.i, and then the one with
the larger a.q, which is also how the square slicer breaks ties.

With the build parameter ``CrossEn`` = 0 the corner logic is left out and
the register block refuses codes 1 and 3. Should either reach the slicer,
it decides on the full square grid of 6 or 12 levels, corners included. The
invalid codes 5 to 7 are sliced as code 4 in every build.

Slicer Outputs
~~~~~~~~~~~~~~

The unit returns, with ``res.valid`` at ``TSlc``:

* ``dec`` = (a.i, a.q), 5 bits signed each
* ``level`` = (a + L - 1) / 2 per component, 0 to L - 1 in 4 bits
* ``soft`` = rsat(y, s, 10) per component, s the soft shift of the
  constellation table
* ``err`` = sat(y - 512 a, 16) per component

The error of a point inside the grid is at most 512 in magnitude, and only
the outer levels and the moved corners give larger values.

Error Power
~~~~~~~~~~~

Both error measures start from the error power of the symbol, clamped to
22 bits:

* m = min(mag2(err), 2^22 - 1)

Symbols of a frozen slot (``gate.freeze`` high, received at ``TGate``) are
left out of both measures.

The short average has a time constant of 32 symbols:

* E' = E + asr(32 m - E, 5) when freeze is low
* E' = E when freeze is high
* ``err_short`` = floor(E' / 2^11)

``err_short`` is therefore the mean error power divided by 64, and it fits
16 bits without saturation. The reset value of E makes ``err_short`` start
at 65535.

MER Window
~~~~~~~~~~

A window closes when it holds 1,024 symbols, and the MER of a closed window
is computed in the slot of the channel's next symbol, from the stored sum.
Each slot first reads

* close = (n = 1024)
* S0 = 0 and n0 = 0 when close is set, S0 = S and n0 = n otherwise

and then accumulates its own symbol when it is not frozen:

* S' = S0 + m and n' = n0 + 1 when freeze is low
* S' = S0 and n' = n0 when freeze is high

S' cannot overflow, because 1,024 m stays below 2^32. When close is set the
slot reports ``mer_new`` = 1 and the new MER, which also replaces the stored
one. Otherwise ``mer_new`` = 0 and ``mer_db`` repeats the stored value. A
frozen slot still closes a full window, and every window holds exactly 1,024
unfrozen symbols however many frozen ones fall within it.

MER Computation
~~~~~~~~~~~~~~~

The MER of a window is MER_dB = 10 log10(Es 2^18 1024 / S), computed in U8.8
dB from the position of the leading one of S and a table on the mantissa
bits that follow it. With S1 = max(S, 1) and k the position of the leading
one of S1 (0 to 31):

* j = wrap(floor(S1 2^6 / 2^k), 6), the 6 bits after the leading one
* D = rnd(197283 k, 8) + T[j]
* ``mer`` = max(Cq - D, 0)

The table has 64 entries of 10 bits,

* T[j] = round(2560 log10(1 + (2 j + 1) / 128)), j = 0 to 63

each the log of the middle of its mantissa interval, from T[0] = 9 to
T[63] = 766. 197283 is 10 log10(2) in units of 2^-16 dB. The constant Cq
is round(2560 log10(Es 2^28)) per constellation, as in the table below.

=========  ====  ========
Code       M     Cq
=========  ====  ========
0          16    24138
1          32    24908
2          64    25733
3          128   26477
4          256   27288
=========  ====  ========

D differs from 2560 log10(S1) by at most 9.5 LSB, so the reported MER is
within 0.04 dB of the exact value. The package ``tqm_mer_log_rom_pkg``
holds T, written by ``rtl/slc/gen_mer_log_rom.py``.

Metrics
~~~~~~~

The unit drives ``met.valid``, ``met.mer_db``, ``met.mer_new`` and
``met.err_short`` at ``TMet``. ``mer_db`` is the MER computed in the slot
when close is set and the stored MER otherwise.

Interfaces
~~~~~~~~~~

The unit connects to the engine through the interfaces below.

==========  ==========================  ========  =================================
Port        Interface                   Cycle     Content
==========  ==========================  ========  =================================
``slot``    ``tqm_slot_if.dst``         0         slot descriptor
``gate``    ``tqm_gate_if.dst``         24        freeze of the slot
``seg``     ``tqm_seg_if.unit``         35, 50    context read data and write
``y``       ``tqm_cplx_if.dst``         43        equalized sample y
``res``     ``tqm_slc_if.src``          45        decision, levels, soft, error
``met``     ``tqm_met_if.slc``          48        MER, window flag, short error
==========  ==========================  ========  =================================

Pipeline
~~~~~~~~

The unit is a fixed-latency pipeline that accepts a slot every 4 cycles. The
following table gives the cycle after issue at which each step takes place.

======  ================================================================
Cycle   Step
======  ================================================================
35      context data, reset values on ``init``
36      close, S0, n0 and the decayed E, S1
37      leading one of S1
38      197283 k, table index
39      D
40      MER of the closed window
43      square decision and corner move
44      error, level and soft output
45      slicer result out, squares of the error
46      m
47      n', E'
48      metrics out, S'
50      context write
======  ================================================================
