Carrier Recovery
----------------

The carrier offset is removed in two places. The coarse mixer rotates every
input sample on the read side of the sample buffer, by a phase that it derives
from the channel's read base, so a channel's mixed samples never depend on the
scheduling of other channels. The fine derotator rotates the equalizer output
of every symbol by the phase of a per-channel DCO, which a phase-locked loop of
second or third order steers. The loop integrator is slowly moved into the
coarse frequency (the offload), so that the equalizer sees a carrier that is
nearly at rest.

Both rotations, and the rotation of the slicer error back into the equalizer
domain, use the same sine and cosine table. Phases are unsigned 24-bit words
in cycles (one turn is 2^24). The fine frequency (the loop integrator) is a
signed 32-bit word in cycles per symbol at 2^-32. The coarse frequency is kept
in the context as a signed 32-bit word in cycles per input sample at 2^-32, and the mixer
receives it rounded to 24 bits at 2^-24, so that small offloads are never lost.

Interfaces
~~~~~~~~~~

The coarse mixer and the carrier loop are two modules. The following table
lists their links to the other units, with the cycle after issue in which each
is valid.

=====================  =======  ==========  ===============================================
Link                   Module   Cycle       Content
=====================  =======  ==========  ===============================================
``win`` (mid)          mixer    TWinMid+1   raw window and its offset, input
``win`` (on time)      mixer    TWinOn+1    raw window and its offset, input
``mixwin`` (mid)       mixer    TMixMid     mixed window, output
``mixwin`` (on time)   mixer    TMixOn      mixed window, output
``need``               mixer    TNeed       samples consumed by the symbol, input
``coarse``             both     TCoarse     coarse frequency of the next symbol
``mode``               loop     any         restart pulses of the context unit, input
``seg`` read           loop     TCarRd+1    CAR segment of the channel, input
``gate``               loop     TGate       freeze of the slot, input
``eqout``              loop     TEqOut      equalizer output z', input
``y``                  loop     TY          equalized sample, output
``slc``                loop     TSlc        decision a and error e, input
``met``                loop     TMet        carrier metrics, output
``err``                loop     TErr        error e' in the equalizer domain, output
``seg`` write          loop     TCarWr      CAR segment of the channel, output
=====================  =======  ==========  ===============================================

Sine and Cosine Table
~~~~~~~~~~~~~~~~~~~~~

The table holds a quarter wave of 1025 unsigned 15-bit entries, for n from 0
to 1024:

  T[n] = floor(2^14 sin(pi n / 2048) + 1/2)

so T[0] = 0 and T[1024] = 16384. The lookup takes a 24-bit phase p and
rounds it to a 12-bit index m = wrap(rnd(p, 12), 12). With the quadrant
q = floor(m / 1024) and n = m mod 1024, the cosine C and sine S of 2 pi m / 4096,
scaled by 2^14, are the signed 16-bit values of the following table.

========  ===============  ===============
q         C                S
========  ===============  ===============
0         T[1024 - n]      T[n]
1         -T[n]            T[1024 - n]
2         -T[1024 - n]     -T[n]
3         T[n]             -T[1024 - n]
========  ===============  ===============

In the equations below, (C, S) = cs(p) denotes this lookup.

Coarse Mixer
~~~~~~~~~~~~

The mixer keeps two words per channel in flops: the phase theta_b of the
sample at the channel's read base (unsigned 24 bits) and the coarse frequency
f_c (signed 24 bits). On a slot with ``init`` set, both are taken as 0 for the
whole slot, in the windows as well as in the updates below.

A window of the slot arrives with its offset ``off`` from the read base and
four 12-bit samples x_k, where k = 0 is the oldest sample and index 0 of the
window. Sample k has the relative index r = off + k and is mixed as follows:

  theta_k = wrap(theta_b + r f_c, 24)

  (C, S) = cs(theta_k)

  u_k.i = rsat(x_k.i C + x_k.q S, 14, 13)

  u_k.q = rsat(x_k.q C - x_k.i S, 14, 13)

which is x_k exp(-j 2 pi theta_k) in the 13-bit mixed sample format. The mid
and the on-time window are mixed alike, each with its own offset, and leave
the mixer LMix = 5 cycles after they arrive.

The words are written at fixed cycles of the slot, in the entry of the slot's
channel. At TNeed + 1 the phase advances by the samples consumed, with the
frequency used for this symbol:

  theta_b <- wrap(theta_b + consumed f_c, 24)

At TCoarse, f_c takes ``coarse.freq``, which the mixer applies from the
channel's next symbol on. Both reset values are 0.

Channel Context
~~~~~~~~~~~~~~~

The loop keeps its words and the states of the frequency and phase-jump
detectors in its context segment. The following table gives the layout of
``car_ctx_t`` from the least significant bit up. Every field is 0 after reset
and on a slot with ``init`` set.

================  ====  ======  =====================================================
Field             Bits  Signed  Meaning
================  ====  ======  =====================================================
``phi``           24    no      DCO phase, cycles at 2^-24
``integ``         32    yes     loop integrator, cycles per symbol at 2^-32
``coarse``        32    yes     coarse frequency, cycles per sample at 2^-32
``save_fine``     32    yes     saved integrator
``save_coarse``   32    yes     saved coarse frequency
``slope``         24    yes     DCO slope S, cycles per symbol per symbol at 2^-32
``slope_avg1``    24    yes     first average A1 of the slope, unit of S
``slope_avg2``    24    yes     second average A2 of the slope, unit of S
``freq_avg1``     32    yes     first average V1 of the integrator, unit of I
``freq_avg2``     32    yes     second average V2 of the integrator, unit of I
``jump_seen``     1     no      ``phase_jump`` of the channel's previous symbol
``jump_dir``      1     no      ``phase_dir`` of the channel's previous symbol
``jump_valid``    1     no      ``phase_dir_valid`` of the channel's previous symbol
``fd``            177   mixed   frequency detector state ``fd_state_t``
``jump``          283   mixed   phase-jump detector state ``jump_state_t``
================  ====  ======  =====================================================

The segment is 751 bits wide (``CarCtxW``), so a 16-channel build holds it in
macros. The mixer's f_c of the channel is always the ``coarse`` field rounded
to 24 bits plus the sweep offset of the slot that wrote it, because both are
written in every slot.

Symbol Start
~~~~~~~~~~~~

The segment is read at TCarRd. The symbol starts from phi0, I0 and F0:

- with ``init``: phi0 = I0 = F0 = 0, and the saved words are 0,
- with ``restore``: phi0 = ``phi``, I0 = ``save_fine``, F0 = ``save_coarse``,
- otherwise: phi0 = ``phi``, I0 = ``integ``, F0 = ``coarse``.

``init`` takes precedence over ``restore``. A restore changes the mixer's f_c
only through F1 below, from the next symbol on. The slope and the detector
states are taken as read on a restore.

The slot holds its loop when the gate or the mode says so:

  hold = ``gate.freeze`` or (``car_mode`` is not CAR_FD and not CAR_DD)

where ``gate.freeze`` is sampled at TGate. The unused mode code 3 therefore
acts as CAR_HOLD.

Recovery Blocks
~~~~~~~~~~~~~~~

The frequency detector, the sweep control and the phase-jump detector of the
recovery chapter are built into the carrier unit. Their controls and start
cycles are given in the following table.

==========  ========  =========================  ============================
Block       Start     ``clear``                  ``hold``
==========  ========  =========================  ============================
fd          TY        ``init`` or not CAR_FD     ``gate.freeze``
jump        TSlc + 2  ``init`` or not LOCKED     ``gate.freeze``
sweep       TGate+1   none                       ``gate.freeze``
==========  ========  =========================  ============================

The frequency detector takes y and the ``fd`` state read at TCarRd, and the
jump detector takes pd, the slicer error e and ``qam`` of this symbol and the
``jump`` state. Both finish
after TMet, so their results enter the segment at TCarWr and reach the loop
and the metrics at the channel's next slot. The sweep control takes the
channel, ``slot.mode.state``, ``cfg.sweep``, ``cfg.rate_ratio``, the
``mode.restart`` pulses of the context unit, and the lock flag
fd_lock0 = (``fd.count`` = 1024) of the state read, which is 0 on a slot
with ``init`` set.

Frequency Offload
~~~~~~~~~~~~~~~~~

Once per symbol, a part of the integrator is moved to the coarse frequency.
With s = ``cfg.adapt.offload_shift`` and R = ``cfg.rate_ratio`` (Rs/Fs, unsigned
U0.16):

  delta = 0 if hold or s = 31, else asr(I0, s)

  I1 = I0 - delta

  F1 = swrap(F0 + rnd(delta R, 16), 32)

The product delta R is exact (48 bits). Note that s = 31 disables the offload,
while a smaller s also moves one LSB per symbol out of a small negative
integrator, because asr rounds towards minus infinity.

Fine Derotator
~~~~~~~~~~~~~~

The equalizer output z' arrives at TEqOut. With (C, S) = cs(phi0), the
equalized sample is

  y.i = rsat(z'.i C + z'.q S, 14, 16)

  y.q = rsat(z'.q C - z'.i S, 14, 16)

that is y = rsat(cmul(z', exp(-j 2 pi phi0))), and it goes to the slicer at
TY.

Phase Detector
~~~~~~~~~~~~~~

The detector forms a signed 16-bit value pd from y and the decision a
(``slc.res.dec``, odd integers) received at TSlc. The mode is ``car_mode`` of
the slot descriptor.

- CAR_DD, decision directed:

    pd = rsat(y.q a.i - y.i a.q, 4, 16)

- CAR_FD, reduced constellation: only samples with mag2(y) > R_q 2^18 are
  used, and with sg(x) = 1 for x >= 0 and -1 for x < 0

    pd = rsat(g_q (y.q sg(y.i) - y.i sg(y.q)), 3, 16)

  and pd = 0 for every other sample.

- CAR_HOLD and mode code 3: pd = 0.

The radius R_q lies between the outermost ring of the constellation and the
next one, except at 256-QAM, where it keeps the 40 points outside the ring
of the frequency detector. Four corner points alone (1.6% of the symbols)
give the loop so rare and so large a correction that it never holds the
phase at 256-QAM, and the hand-over to the decision-directed loop then fails.
g_q matches the mean slope of the reduced detector, taken over
all points, to that of the decision-directed one, so that one set of loop
gains serves both modes. The following table gives both constants.

=========  ====  ====  ===========================================
Code       M     R_q   g_q
=========  ====  ====  ===========================================
0          16    14    3
1          32    30    5
2          64    86    24
3          128   158   36
4          256   282   21
=========  ====  ====  ===========================================

For small phase errors the decision-directed slope is
K_d = 512 Es / 16 = 32 Es per radian, with Es from the constellation table.
The reduced detector reaches 0.90 K_d at 16-QAM, 0.99 K_d at 128-QAM and
K_d within 0.4 % at the other constellations.

Loop Filter and DCO
~~~~~~~~~~~~~~~~~~~

The loop is proportional plus integral, with the gain fields of
``cfg.car_gain``. The shifts are changed by the slot as the Carrier Loop
Gains section of the recovery chapter gives. In CAR_FD at 128-QAM the loop
uses kp_shift + 2 and ki_shift + 4, and in CAR_DD with ``slot.mode.state``
LOCKED or WARM it uses kp_shift - 1 and ki_shift - 2, limited at 0. The
products 256 kp_mant pd and 256 ki_mant pd stay below 2^31 in magnitude, so
a shift of 32 or more rounds them to 0 and the unit limits the changed
shifts at 32. When hold is low:

  k = swrap(rnd(256 ki_mant pd, ki_shift), 32)

  P = rnd(256 kp_mant pd, kp_shift)

  I2 = swrap(I1 + k + f + s, 32)

and when hold is high, P = 0 and I2 = swrap(I1 + s, 32) outside LOCKED and
WARM. A held slot of LOCKED or WARM coasts on the integrator averages
instead (below). The aid term f and the slope term s are given below. The
DCO phase of the channel's next symbol is

  phi1 = wrap(phi0 + asr(I2, 8) + P, 24)

so a held loop keeps turning at its frequency from before the hold, moved on
by the averaged slope in LOCKED and WARM.

The frequency aid moves the integrator by the detector output while the
detector has not yet settled. With F and C the ``freq`` and ``coh`` fields of
the ``fd`` state read at TCarRd,

  f = sat(F, 16) 2^(16 - a_f)

on a slot with hold low, ``car_mode`` CAR_FD, ``slot.mode.state`` ACQUIRE,
C < K_f and an aid shift a_f in the following table, and f = 0 on every other
slot. K_f is the lock threshold of the frequency detector in the recovery
chapter. The cross constellations get no aid, and codes 5 to 7 use the value
of code 4.

=========  ====  =====
Code       M     a_f
=========  ====  =====
0          16    10
1          32    none
2          64    10
3          128   none
4          256   11
=========  ====  =====

The loop is of third order in LOCKED and WARM, through the DCO slope S of the
segment. The slot's state is taken from ``slot.mode.state``, and the slope
term and the next slope S' follow the rules below:

- LOCKED or WARM, hold low, CAR_DD: s = S, S' = sat(S + asr(k, 6), 24),
  A1' = A1 + rnd(S - A1, 10) and A2' = A2 + rnd(A1 - A2, 10),
- LOCKED or WARM, hold high: s = 2 A1 - A2 when \|S - (2 A1 - A2)\| < 4096
  and s = S otherwise, with S' = S, A1' = A1 and A2' = A2,
- every other slot: s = 0 and S' = A1' = A2' = 0.

S, A1 and A2 on the right are the values read at TCarRd. A WARM slot in
CAR_FD with hold low therefore clears the slope and its averages, and the
offload never enters them. Each average moves towards its input, so A1 and
A2 stay within 24 bits.

The integrator averages V1 and V2 follow I2 in the same slots, after the
offload of the slot has been taken out of them as out of the integrator.
With W1 = V1 - delta and W2 = V2 - delta:

- LOCKED or WARM, hold low, CAR_DD: V1' = swrap(W1 + rnd(I2 - W1, 10), 32)
  and V2' = swrap(W2 + rnd(W1 - W2, 10), 32),
- LOCKED or WARM, hold high, \|I1 - (2 V1 - V2)\| < 2^19:
  V1' = swrap(V1 + s, 32), V2' = swrap(V2 + s, 32) and
  I2 = swrap(2 V1' - V2', 32), in place of swrap(I1 + s, 32),
- LOCKED or WARM, hold high, otherwise: I2 = swrap(I1 + s, 32) and
  V1' = V2' = I2,
- every other slot: V1' = V2' = I2.

V1 and V2 on the right are the values read at TCarRd, and delta is 0 on a
held slot, so I1 = I0 there. The difference I1 - (2 V1 - V2) is exact. A
held slot of LOCKED or WARM therefore runs the DCO at 2 V1 - V2 of the last
unheld slot, moved on by s in every held slot, and the later held slots of
the same freeze find I1 = 2 V1 - V2. The recovery chapter gives the reason
for the averages (DCO Slope).

Error Rotation
~~~~~~~~~~~~~~

The slicer error e (``slc.res.err``) is rotated back into the equalizer
domain with the same (C, S) that derotated the symbol, and the result e' is
sent at TErr:

  err.ffe.i = rsat(e.i C - e.q S, 14, 16)

  err.ffe.q = rsat(e.i S + e.q C, 14, 16)

The derotation and the error rotation are the same block (``tqm_car_rot``),
instantiated once for each direction. It forms the four products from the
Booth digits of C and S in one stage and the rounded sums in the next.

Context Write and Outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

At TCarWr the segment is written with ``phi`` = phi1, ``integ`` = I2,
``coarse`` = F1, ``slope`` = S', ``slope_avg1`` = A1', ``slope_avg2`` = A2',
``freq_avg1`` = V1', ``freq_avg2`` = V2',
the next states of both detectors and their ``phase_jump``,
``phase_dir`` and ``phase_dir_valid`` in ``jump_seen``, ``jump_dir`` and
``jump_valid``. On a slot
with ``save`` set, ``save_fine`` = I2 and ``save_coarse`` = F1; otherwise
both keep the values read at TCarRd (0 on a slot with ``init`` set). The
saved and stored coarse frequencies never include the sweep offset.

The outputs to the other units are the following:

- ``coarse.freq`` = swrap(rnd(F1, 8) + ``sweep_off``, 24) at TCoarse, in
  every slot,
- ``met.car_freq`` = I1, the integrator after the offload and before the loop
  update, as a 32-bit two's complement word at TMet,
- ``met.fd_lock`` = fd_lock0, and ``met.phase_jump``, ``met.phase_dir``
  and ``met.phase_dir_valid`` equal ``jump_seen``, ``jump_dir`` and
  ``jump_valid`` of the segment read, at TMet,
- ``met.sweep_expired`` = ``expired`` of the sweep control for the slot, at
  TMet.

``met.fd_lock`` and the three jump outputs therefore describe
the channel's previous symbol, one symbol later than the detectors raise them.
``met.sweep_expired`` describes the slot itself, because the sweep control
finishes at TGate + 6. The sweep starts after TGate because a frozen symbol
keeps its dwell count.

Loop Presets
~~~~~~~~~~~~

The presets place the closed-loop poles of the linearized loop at
z = exp(s T) for the natural frequency w_n T and a damping of 0.707. The
detector gain at 2 pi K_d per cycle turns the register gains into the loop
gains

  K_p = 2 pi K_d kp_mant 2^(8 - kp_shift) / 2^24

  K_i = 2 pi K_d ki_mant 2^(8 - ki_shift) / 2^32

and the characteristic polynomial z^2 + (K_p + K_i - 2) z + (1 - K_p) gives

  K_p = 1 - exp(-2 zeta w_n T)

  K_i = 1 + exp(-2 zeta w_n T) - 2 exp(-zeta w_n T) cos(w_n T sqrt(1 - zeta^2))

The mantissas are rounded to the nearest integer, with the shift that puts
them between 128 and 255. The following table gives the presets as
kp_mant / kp_shift and ki_mant / ki_shift. Every preset places the poles within
0.1 % of the target w_n T and within 0.003 of the damping.

=========  ==================  ==================  ==================  ==================
M          w_n T = 0.01        w_n T = 0.015       w_n T = 0.03        w_n T = 0.15
=========  ==================  ==================  ==================  ==================
16         234/9, 212/8        175/8, 238/7        173/7, 235/5        199/5, 169/0
32         234/10, 212/9       175/9, 238/8        173/8, 235/6        199/6, 169/1
64         223/11, 202/10      167/10, 226/9       165/9, 224/7        190/7, 161/2
128        229/12, 207/11      171/11, 232/10      169/10, 230/8       195/8, 165/3
256        221/13, 200/12      165/12, 224/11      163/11, 221/9       188/9, 159/4
=========  ==================  ==================  ==================  ==================

``cfg.car_gain`` holds the preset for w_n T = 0.015. The shift changes of
the Loop Filter and DCO section widen it to about 0.03 in LOCKED and WARM,
and narrow it to about 0.0038 in CAR_FD at 128-QAM.

The offload adds a third pole near z = 1 - 2^-s, which the offload shift s
must keep well below the natural frequency (s = 8 or more for w_n T = 0.01).
