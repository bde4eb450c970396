Equalizer
---------

The equalizer holds a 16-tap fractionally spaced FFE at T/2 and a 24-tap DFE
at T, both ahead of the carrier derotator. The DFE runs on a line of past
outputs. During blind acquisition each entry is the equalizer output limited
to the constellation, and in decision-directed mode it is the decided point
rotated back into the equalizer domain. Both filters adapt by stochastic
gradient on one error, the CMA error during blind acquisition and the slicer
error in decision-directed mode. All channels share one set of 24 complex
multiply-accumulate lanes. A slot first
applies the update learned from the previous symbol of its channel, then
filters the new samples with the updated coefficients. The errors of the
current symbol arrive late in the slot and are stored in the context, to be
applied by the channel's next slot.

Words and Formats
~~~~~~~~~~~~~~~~~

The equalizer uses the words below. A complex word has an I and a Q
component of the width given.

==================  =======  =================================================
Word                Bits     Meaning
==================  =======  =================================================
x                   16       FFE input sample, datapath scale
f                   10       DFE line entry, one LSB is 32 datapath LSB
c                   24       stored FFE coefficient, 1.0 is 2^20
b                   24       stored DFE coefficient, 1.0 is 2^20
asr(c, 8)           16       filter coefficient, 1.0 is 2^12
z'                  16       equalizer output, datapath scale
e'                  16       slicer error in the equalizer domain
e                   16       stored error (LMS or CMA)
m                   16       CMA modulus deviation
==================  =======  =================================================

In the equations of this chapter n counts the symbols of one channel. A
product of two complex values is ``cmul``, and every sum is exact until the
stated rounding.

Context
~~~~~~~

The state that the previous symbol left for the current one is split over
two segments by the cycle in which it is known. The EQ line segment holds the
lines, which are complete once the new samples are in, and the EQ segment
holds the fields that wait for the decision and the errors. Their fields are
listed below from the most significant bit down, and a complex field has Q
above I.

The EQ line segment is ``EqLineW`` = 992 bits wide.

=============  =====  ========================================================
Field          Bits   Content
=============  =====  ========================================================
dline          480    24 DFE line entries f(n-2) to f(n-25), newest in entry 0
xline          512    16 samples of the previous FFE line, newest in entry 0
=============  =====  ========================================================

The EQ segment is ``EqCtxW`` = 105 bits wide.

=============  =====  ========================================================
Field          Bits   Content
=============  =====  ========================================================
energy_last    16     last complete tap energy, unsigned
energy_part    16     FFE part of the tap energy from the last even symbol
cost           16     short CMA cost, unsigned
err_ffe        32     stored error e of the previous symbol
upd_fine       1      previous symbol had the fine step
upd_dfe        1      DFE was on in the previous symbol
upd_en         1      previous symbol was not frozen
upd_mode       2      equalizer mode of the previous symbol
dfe_new        20     DFE line entry f(n-1) of the previous symbol
=============  =====  ========================================================

The COEF segment holds one row of coefficients, ``CoefRowW`` = 1920 bits,
as listed below. Entry 0 of each array is in the least significant bits, and
each complex coefficient has Q above I.

=============  =====  ========================================================
Field          Bits   Content
=============  =====  ========================================================
dfe            1152   24 DFE coefficients b(0) to b(23)
ffe            768    16 FFE coefficients c(0) to c(15)
=============  =====  ========================================================

The store reads the saved row in place of the live row on a slot with
``restore`` set, and copies the written row to the saved row on a slot with
``save`` or ``init`` set. The equalizer itself does not distinguish the rows.

Slot Start
~~~~~~~~~~

On a slot with ``init`` set the read data of the three segments is ignored and
the values below are used instead. The slot then runs as any other.

==================  ==========================================================
Value               Reset value
==================  ==========================================================
c(i)                2^20 + j0 for i = ``cfg.mode.main_tap``, and 0 otherwise
b(j)                0
xline, dline        0
dfe_new             0
err_ffe             0
upd_en              0 (no pending update)
upd_mode, upd_dfe   0
upd_fine            0
cost                0
energy_part         0
energy_last         0
==================  ==========================================================

The main tap counts T/2 samples from the newest entry of the line, so
main tap k delays the signal by k half symbols.

On a slot with ``restore`` set (and ``init`` clear) the COEF data is the saved
row, the EQ and EQ line data are used as read, and the pending update is
skipped. When
both bits are set, ``init`` takes precedence.

Coefficient Update
~~~~~~~~~~~~~~~~~~

The update of slot n uses the stored fields of symbol n-1: the errors, the
lines and the mode bits. It is applied to the coefficients read at the start
of the slot, c(n-1) and b(n-1). The FFE update is enabled when

    apply_ffe = upd_en and (upd_mode = EQ_CMA or upd_mode = EQ_LMS)

and the DFE update when

    apply_dfe = upd_en and (upd_mode = EQ_CMA or upd_mode = EQ_LMS) and upd_dfe

Both are forced low on an init or restore slot. The mode code 3 behaves as
EQ_HOLD. The step shifts are taken from the configuration of slot n as the
following table gives.

==========  =============================  ==================================
upd_mode    FFE step shift s               DFE step shift s_d
==========  =============================  ==================================
EQ_LMS      ``cfg.adapt.mu_ffe_shift``     ``cfg.adapt.mu_dfe_shift`` + 4
EQ_CMA      ``cfg.adapt.mu_cma_shift``     ``cfg.mode.dfe_cma_shift``
==========  =============================  ==================================

When ``upd_fine`` is set, 1 is added to s and s_d, and the sums are limited
at 31.

For every FFE tap i from 0 to 15, with x(i) = xline(i) and e = err_ffe:

    g(i) = cmul(e, conj(x(i)))                       (33 bits per component)

    c(n, i) = sat(c(n-1, i) - rnd(g(i), s), 24)       when apply_ffe

    c(n, i) = c(n-1, i)                              otherwise

For every DFE tap j from 0 to 23, with the line entries of the previous
symbol a(j) = dline(j) and the same error e = err_ffe:

    g_d(j) = cmul(e, conj(a(j)))

    b'(j) = sat(b(n-1, j) - rnd(g_d(j), s_d), 24)

    b(n, j) = min(max(b'(j), -L), L)    when apply_dfe and upd_mode = EQ_CMA

    b(n, j) = b'(j)                     when apply_dfe and upd_mode = EQ_LMS

    b(n, j) = b(n-1, j)                 otherwise

with the tap limit L = ``cfg.mode.dfe_limit`` 2^12. ``dfe_limit`` is
unsigned, so 256 would be a limit of 1.0, and 0 holds the DFE at zero in
blind acquisition.

Rounding, saturation and the limit act on each component apart, and the
difference is taken exactly before ``sat``, so a coefficient never wraps.
In units of the grid, the step sizes are mu = 2^-(s+2) for LMS and
mu = 2^-(s+9) for CMA (with the CMA error scale below). The DFE step is
mu_d = 2^-(s_d+7) for LMS, which is 2^-(``mu_dfe_shift`` + 11), and
mu_d = 2^-(s_d+14) for CMA.

Lines
~~~~~

After the update the new samples and the newest DFE line entry enter the
lines. The pair of slot n from the AGC holds ``mid`` (earlier) and ``on``
(later).

    x(n) = [on, mid, xline(0), xline(1), ..., xline(13)]

    a-line(n) = [dfe_new, dline(0), dline(1), ..., dline(22)]

Entry 0 is the newest in both lines. The lines are shifted on every slot,
whatever the mode.

Filter
~~~~~~

The FFE and DFE sums of slot n are formed exactly and added before one
rounding:

    S_f = sum over i of cmul(asr(c(n, i), 8), x(n, i))

    S_d = sum over j of cmul(asr(b(n, j), 8), a-line(n, j))

    z' = rsat(S_f + 32 S_d, 12, 16)

Each component is rounded and saturated apart, and S_f + 32 S_d fits in 38
bits. When ``slot.mode.dfe_on`` of slot n is low, S_d is taken as 0. A filter
coefficient of 1.0 passes a sample unchanged, and a DFE coefficient of 1.0 on
line entry f gives 32 f. The DFE output is added, so its taps converge to
minus the echo. The carrier unit derotates z' to form y.

DFE Line Entry
~~~~~~~~~~~~~~

Slot n forms the entry f(n) that slot n+1 shifts into the DFE line, from z'
of slot n and the error ``err.ffe`` = e' that the carrier unit returns for
it. The rule depends on ``slot.mode.eq_mode`` of slot n and acts on each
component apart, as the following table gives.

==================  ==========================================================
eq_mode             f(n)
==================  ==========================================================
EQ_LMS              sat(rnd(z' - e', 5), 10), the difference exact
every other code    min(max(sat(rnd(z', 5), 10), -K_q), K_q)
==================  ==========================================================

In decision-directed mode z' - e' is the decided point rotated back into the
equalizer domain. In every other mode the output is limited to K_q, the
largest point radius of the constellation in line units (16 max \|a\|,
rounded), so that an unconverged output cannot drive the recursion beyond
the constellation. The following table gives K_q by ``cfg.mode.qam``. Codes
5 to 7 use the value of code 4.

=========  ====  =====
Code       M     K_q
=========  ====  =====
0          16    68
1          32    93
2          64    158
3          128   209
4          256   339
=========  ====  =====

A runaway recursion is therefore bounded by K_q in the line and by the
saturation of z'. It shows as a high CMA cost and tap energy, which the
divergence rule of the sequencer turns into a cold restart.

CMA Error and Cost
~~~~~~~~~~~~~~~~~~

The CMA error is formed from z' in every slot, whatever the mode. R2 is the
R2 x 2^18 column of the Constellations table for ``cfg.mode.qam``.

    m = rsat(mag2(z') - R2, 12, 16)

    e_cma = rsat(z'.i m, 13, 16) + j rsat(z'.q m, 13, 16)

With z' and R2 in grid units, e_cma is 4 z' (\|z'\|^2 - R2) in LSB, so a
corner point of 256-QAM still fits. The short CMA cost averages \|m\| over
about 16 symbols:

    cost(n) = cost(n-1) + asr(\|m\| - cost(n-1), 4)

\|m\| is at most 32768 and cost(n) stays within 0 to 32768, so no saturation
is needed. On a slot with ``gate.freeze`` high the cost is held,
cost(n) = cost(n-1).

Stored Errors
~~~~~~~~~~~~~

Slot n stores the fields below for slot n+1. ``err.ffe`` is the error e'
delivered by the carrier unit in this slot, and the mode is
``slot.mode.eq_mode`` of slot n.

==============  =====================  =================  ===================
Field           EQ_LMS                 EQ_CMA             EQ_HOLD or code 3
==============  =====================  =================  ===================
err_ffe         ``err.ffe``            e_cma              0
==============  =====================  =================  ===================

In addition ``upd_mode`` = ``slot.mode.eq_mode``, ``upd_dfe`` =
``slot.mode.dfe_on``, ``upd_fine`` = ``slot.mode.fine`` and ``upd_en`` = not
``gate.freeze`` of slot n, so nothing learned from a frozen symbol is ever
applied. ``dfe_new`` = f(n) of the DFE Line Entry section, and xline and
dline take the whole lines x(n) and a-line(n) as used by the filter of
slot n.

Metrics
~~~~~~~

The tap energy is measured over two symbols from the coefficients as read,
c(n-1) and b(n-1) (the reset row on an init slot and the saved row on a
restore slot):

    P = usat(rnd(sum over i of mag2(asr(c(n-1, i), 8)), 12), 16)   even seq

    P = usat(rnd(sum over j of mag2(asr(b(n-1, j), 8)), 12), 16)   odd seq

A tap energy of 1.0 reads as 4096. On an even ``seq``, energy_part = P and
energy_last is kept. On an odd ``seq``, energy_last = usat(energy_part + P,
16) and energy_part is kept. The reported ``tap_energy`` is energy_last
after this step. The metrics below are valid at ``TMet``.

==============  ==============================================================
Metric          Value
==============  ==============================================================
cma_cost        cost(n)
tap_energy      energy_last of slot n
coef_sat        1 when ``sat`` clamped any component of any c(n, i) or b(n, j)
==============  ==============================================================

Step-Size Presets
~~~~~~~~~~~~~~~~~

The presets below scale one set of normalized step sizes (CMA 10^-3, LMS FFE
2 10^-3, DFE 10^-3 at unit signal power) to each constellation. They are the
values of ``cfg.adapt`` that the top-level tests use.

=========  ==============  ==============  ==============
M          mu_cma_shift    mu_ffe_shift    mu_dfe_shift
=========  ==============  ==============  ==============
16         8               10              2
32         10              11              3
64         12              12              4
128        14              13              5
256        16              14              6
=========  ==============  ==============  ==============

The main tap and the DFE of blind acquisition take their presets from
``cfg.mode``. They depend on the symbol rate as well as the constellation,
and the table below gives them for rates below 2.5 MBd and from 2.5 MBd up.
The same values are used by the top-level tests and by the floating-point
receiver.

=====  ==========  ===========  ===========  ===============
M      Rate        main_tap     dfe_limit    dfe_cma_shift
=====  ==========  ===========  ===========  ===============
16     < 2.5 MBd   10           32 (0.125)   4
16     >= 2.5 MBd  4            32 (0.125)   4
32     < 2.5 MBd   10           32 (0.125)   6
32     >= 2.5 MBd  4            32 (0.125)   6
64     < 2.5 MBd   10           32 (0.125)   8
64     >= 2.5 MBd  4            32 (0.125)   8
128    < 2.5 MBd   10           32 (0.125)   10
128    >= 2.5 MBd  4            32 (0.125)   10
256    < 2.5 MBd   10           32 (0.125)   14
256    >= 2.5 MBd  12           32 (0.125)   16
=====  ==========  ===========  ===========  ===============

At 7 MBd a main tap of 4 leaves 5.5 symbols of FFE behind the main path, so
CMA can remove echoes of several symbols before the DFE has learned them.
At 1 MBd an echo of the same delay spans fewer symbols, and main tap 10
locks 256-QAM under every echo model of the tests at about 0.1 dB of MER
below main tap 12.

A late main tap gives the best MER on a flat channel, so at 256-QAM and
7 MBd the MER and the symbol error rate on AWGN set the choice. On the model,
main tap 12 gives 30.81 dB of soft MER on the 256-QAM MER case against
30.66 dB at main tap 10, and a mean symbol error rate of 2.0e-3 on the
16 channels of the 256-QAM SER case against 2.7e-3 at main tap 10. Main
taps 8, 6 and 4 lose more still against theory. Main tap 10 locks 256-QAM at 7 MBd
under CableLabs 1 after 4,097 symbols where main tap 12 needs 36,865, but
it misses the MER target of the flat channel, so 12 is kept. With a DFE
shift of 16 only main taps 10 and 12 reach LOCKED within the 6,600 symbols
of the WARM divergence case. An odd main tap never locked at 7 MBd.

The DFE CMA shift rises by 2 from one constellation to the next, as the CMA
shift does. At 256-QAM and 1 MBd a shift of 14 locked every echo model. At
256-QAM and 7 MBd the shift of 16 keeps every lock of the flat-channel tests
within its bound, where 12 to 15 each delay one of them beyond it. A tap
limit of 64 in place of 32 changed no lock time. The figures of this
section were measured on the model with the ``model_run`` target of the
top-level test makefile.

The floating-point receiver uses these presets and the normalized steps
above.

Lane Schedule
~~~~~~~~~~~~~

A lane takes two complex operands and forms their product in a multiply stage
and an add stage. It can also take the conjugate of the second operand, or
form mag2 of each operand (I part for the first, Q part for the second).
Every lane operation of a slot falls on a fixed cycle after issue, as listed
below, so every lane serves at most one slot in any cycle.

The operands and the operation are selected and registered in the cycle
before the lane cycle, so the slot strobes that steer the selection end at
the operand registers. The DFE update products take their operands from the
EQ read data in cycle 23, and the tap energy of cycle 25 from the COEF read
data in cycle 24, because the registered copies arrive a cycle later.

=====  =====  ======  =====================================================
Cycle  Phase  Lanes   Operation
=====  =====  ======  =====================================================
24     0      0-23    DFE update products, e conj(a(j))
25     1      0-15    FFE update products, e conj(x(i))
25     1      16-23   tap energy, 16 coefficients
27     3      16-19   tap energy, DFE taps 16 to 23 on odd seq
30     2      0-23    DFE filter products
31     3      0-15    FFE filter products
=====  =====  ======  =====================================================

On an even ``seq`` lanes 16 to 23 at cycle 25 take the FFE taps, two to a
lane. On an odd one they take DFE taps 0 to 15, and lanes 16 to 19 at cycle
27 take taps 16 to 23. The lane cycles at 27 lie in the FFE filter cycle of the
slot issued 4 cycles earlier, which uses lanes 0 to 15 only.

Each update is applied in three stages after its products: the step shift,
the difference and the saturation. The new DFE coefficients are loaded at
the end of cycle 28 and the new FFE coefficients at the end of cycle 29, in
time for the operand selection of the filter products.

Timing
~~~~~~

The unit accepts a slot every 4 cycles. The table below gives the cycle after
issue of every port event.

==================  =====  ====================================================
Event               Cycle  Content
==================  =====  ====================================================
EQ read data        23     fields of the previous symbol
EQ line read data   23     x(n-1) and a-line(n-1)
COEF read data      24     c(n-1) and b(n-1)
gate                24     ``gate.freeze`` of the slot
scaled pair         29     ``mid`` and ``on``
EQ line write       31     x(n) and a-line(n)
COEF write          32     c(n) and b(n)
eqout               39     z'
metrics             48     cma_cost, tap_energy, coef_sat
err                 49     ``err.ffe``
EQ write            51     the other fields of the Stored Errors section
==================  =====  ====================================================

Each field is held only from its read to its last use or its write. The
lines are held in two slot-rate registers, loaded at the end of cycles 23 and
27, and the EQ line segment is written from the second one and the registered
pair. The oldest line entry is dropped after the DFE update products take it
from the read data, and the two oldest samples after the FFE update
products. The errors and mode bits read from the EQ segment are used up by
cycle 27, so only cost, energy_part and energy_last travel on to the EQ
write, joined by the DFE line entry, the CMA error and the cost of the slot.
The EQ write data is not registered in the unit, because the store holds
each write to its flop array in a register before the row is written.

The DFE sum leaves its adder tree at cycle 36 and enters the FFE tree as
32 S_d, so that z' is rounded once at cycle 38. The blind line entry is
formed from z' at cycle 39, and the LMS entry from z' and ``err.ffe`` at
cycle 50. The DFE limit acts beside the 24-bit saturation, in the stage that
loads the new DFE coefficients at cycle 28.

Ports
~~~~~

The ports of ``tqm_eq`` are listed below.

================  ====================  =====================================
Port              Type                  Use
================  ====================  =====================================
``clk``           input                 clock
``rst_n``         input                 synchronous reset, active low
``slot``          ``tqm_slot_if.dst``   slot descriptor at issue
``seg_eq``        ``tqm_seg_if.unit``   EQ segment, ``EqCtxW`` bits
``seg_eq_line``   ``tqm_seg_if.unit``   EQ line segment, ``EqLineW`` bits
``seg_coef``      ``tqm_seg_if.unit``   COEF live row, ``CoefRowW`` bits
``scaled``        ``tqm_pair_if.dst``   AGC output pair
``gate``          ``tqm_gate_if.dst``   freeze of the slot
``err``           ``tqm_err_if.dst``    slicer error in the equalizer domain
``eqout``         ``tqm_eqout_if.src``  equalizer output z'
``met``           ``tqm_met_if.eq``     metrics
================  ====================  =====================================
