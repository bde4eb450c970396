Sequencer
---------

The sequencer (``tqm_sup``) runs one state machine per channel. In each slot
it reads the metrics of the symbol, decides the state and the modes of the
channel's next symbol, and writes them to the mode flops at ``TSupWr``
(cycle 54), where the context store picks them up at the channel's next
issue. The same slot sends the per-symbol status and events to the register
block and the output beat to the queues.

States
~~~~~~

The state of a symbol is ``slot.mode.state``, the state that the sequencer
wrote for it. A symbol that arrives in an undefined encoding is treated as
one in ACQUIRE with a zero count. The following table gives the modes that
each state writes for the channel's next symbol, where ``timer`` is the
count written back with it.

=======  ========================  ===================  ========================  ===================
State    Equalizer                 DFE                  Carrier                   Fine step
=======  ========================  ===================  ========================  ===================
OFF      EQ_HOLD                   off                  CAR_HOLD                  off
ACQUIRE  EQ_CMA                    on                   CAR_FD                    ``timer`` >= 2048
TRACK    EQ_LMS                    on                   CAR_DD                    ``timer`` >= 3000
LOCKED   EQ_LMS                    on                   CAR_DD                    on
WARM     EQ_HOLD, EQ_LMS from      on                   CAR_FD, CAR_DD from       on
         ``timer`` = 512                                ``timer`` = 512
COLD     EQ_HOLD                   off                  CAR_HOLD                  off
=======  ========================  ===================  ========================  ===================

The DFE runs in every active state. In ACQUIRE it adapts on the CMA error
from a line of limited equalizer outputs, with its taps held within
``dfe_limit``. With the fine step the equalizer adds 1 to every step shift
(CMA, FFE and DFE), which halves the preset step.

Context
~~~~~~~

The unit keeps the fields below in its context segment. The store presents
them one cycle after ``TSupRd`` (cycle 40) and the unit writes them back at
``TSupWr``. On a slot with ``init`` set the read data is ignored and the
reset values are used instead.

==========  ==================  ===========================================  ======
Field       Format              Meaning                                      Reset
==========  ==================  ===========================================  ======
``timer``   unsigned 24         unfrozen symbols in ACQUIRE, TRACK or WARM   0
``hold``    unsigned 8          freeze hangover count H                      0
``div``     unsigned 9          consecutive diverged symbols                 0
``frozen``  unsigned 12         consecutive symbols with ``gate.freeze``     0
``band``    1                   band-edge check of the previous symbol       0
==========  ==================  ===========================================  ======

The packed struct ``sup_ctx_t`` of ``tqm_sup_pkg`` holds the fields in the
order ``timer``, ``hold``, ``div``, ``frozen``, ``band`` from the most
significant bit down, 54 bits in all (``SupCtxW``).

Transitions
~~~~~~~~~~~

The decision uses ``cfg.lock``, ``gate.impulse``, ``gate.loss`` and
``gate.freeze`` of the slot (``TGate``), ``met.err_short``,
``met.mer_db``, ``met.mer_new``, ``met.fd_lock``, ``met.sweep_expired``,
``met.tap_energy``, ``met.cma_cost``, ``met.band_corr`` and
``met.car_freq`` (``TMet``), ``mode.saved_valid`` of the channel, and the
channel's bit of ``csr.enable`` sampled at ``TSupWr``. ``band`` is the
context bit of the Band-Edge Check in the Recovery chapter, formed from the
metrics of the channel's previous symbol.

A symbol is frozen when ``gate.freeze`` of its slot is high. The new count
is t = ``timer`` + 1, saturated at 2^24 - 1, on a symbol that is not frozen,
and t = ``timer`` on a frozen one. Every test of a count uses t. All
comparisons are unsigned, but ``lock_mer`` - 768 is a signed difference. A
window is a symbol with ``mer_new`` set, and a window reaches the lock MER
when ``mer_db`` >= ``lock_mer``. The following table gives the exits of
each state s in order of precedence. The first row that holds gives the
next state s', and a state without such a row is kept.

=======  ===============================================================  =======
s        Condition                                                        s'
=======  ===============================================================  =======
OFF      every symbol                                                     ACQUIRE
ACQUIRE  t >= 2048, ``mer_db`` >= ``lock_mer`` - 768 and ``fd_lock``      TRACK
         (``fd_lock`` is not required at 32- and 128-QAM)
ACQUIRE  ``sweep_expired``                                                COLD
TRACK    a window reaches the lock MER and ``band`` is set                LOCKED
TRACK    a window reaches the lock MER and ``band`` is clear              COLD
TRACK    a window with t >= 3072 (t >= 4096 at 256-QAM)                   ACQUIRE
TRACK    ``track_timeout`` is not 0 and t >= 256 ``track_timeout``        COLD
LOCKED   ``err_short`` > ``loss_err`` or ``gate.loss``, with              WARM
         ``saved_valid`` set
LOCKED   ``err_short`` > ``loss_err`` or ``gate.loss``, with              COLD
         ``saved_valid`` clear
WARM     t >= 1536, a window reaches the lock MER and ``band`` is set     LOCKED
WARM     t >= 1536, a window reaches the lock MER and ``band`` is         COLD
         clear
WARM     a window with t >= 2560                                          COLD
WARM     ``track_timeout`` is not 0 and t >= 256 ``track_timeout``        COLD
COLD     every symbol                                                     ACQUIRE
=======  ===============================================================  =======

Two rules take precedence over the table. A channel whose enable bit is
clear goes to OFF. In ACQUIRE, TRACK, LOCKED and WARM a divergence run
that reaches 256 symbols leads to COLD (event ``ev_diverge``). The run
counts the symbols that meet the test of the Divergence section of the
Recovery chapter. It continues across changes between these four states
and restarts from 0 in OFF and COLD, on a disabled channel and on
``init``.

``timer`` is written back as t while the state stays ACQUIRE, TRACK or
WARM, and as 0 on every change of state and in OFF, LOCKED and COLD. The
count therefore pauses on every frozen symbol, so a burst neither times out
a TRACK or WARM attempt nor moves the step changes of the table, and each
pause is bounded by ``cfg.freeze.max_len``. Its saturation means that a
channel without a timeout or a sweep dwell never falls back below the
counts of the table.

A channel that enters TRACK with a rotated or unconverged output settles in
a false decision-directed equilibrium at the MER of an output without phase
structure, 10 log10(1.5 Es), which lies within 3 dB of the lock MER for
every constellation. Without a further exit it stays there until the
timeout. A window of 1,024 symbols that ends in TRACK below the lock MER
therefore sends the channel back to ACQUIRE once t >= 3072, with a window
that starts after the first 2,048 symbols of LMS. The exit keeps the equalizer,
the carrier context and the sweep position.

At 256-QAM the limit is t >= 4096, the first window that starts after the
step change at t = 3000, because LMS reaches the lock MER only with the
smaller step. With 3072 at 256-QAM one channel of the CI case failed two
attempts and locked after 18,433 symbols, and with 4096 at 128-QAM one
channel of the 20,000-symbol case locked after 15,361.

The reasons for the WARM and COLD exits, the divergence test and the
band-edge check are given in the Sequencer Recovery section of the
Recovery chapter.

Next Modes
~~~~~~~~~~

The hangover count follows the impulse flag:

* H' = 0 when the freeze reaches ``cfg.freeze.max_len``
* H' = ``cfg.freeze.hangover`` when ``gate.impulse`` is set
* H' = max(H - 1, 0) otherwise

``frozen`` saturates at 4,095, so a ``max_len`` of 0 never ends a freeze.

The unit writes for the next symbol of the channel:

* ``mode`` = the modes of s' from the state table, with ``freeze`` = (H' > 0)
  and ``reseed`` = 1 when the freeze reached ``max_len``
* ``save`` = 1 when s = s' = LOCKED, ``mer_new`` is set, ``mer_db`` >=
  ``save_mer`` and ``gate.freeze`` is low
* ``restore`` = 1 when s' = WARM and s is not WARM
* ``first`` = 1 exactly when ``ev_lock_loss`` is raised, so the first beat
  after every loss of lock carries FIRST

A ``restart`` pulse of the mode interface sets the channel's mode flops to
the modes of ACQUIRE, with ``freeze``, ``reseed``, ``save``, ``restore``
and ``first`` clear. The context store runs a restart only when the channel
is out of flight, and the next slot of the channel carries ``init``. After
reset every channel holds the modes of OFF.

Status and Events
~~~~~~~~~~~~~~~~~

At ``TSupWr`` of every slot the unit drives the status of the channel to
the register block. The following table lists the fields.

====================  ==============================================================
Field                 Value
====================  ==============================================================
``st_valid``          1
``st_ch``             channel of the slot
``st_state``          s'
``st_saved_valid``    ``saved_valid`` of the channel from the mode interface
``st_mer``            ``met.mer_db``
``st_car_freq``       ``met.car_freq``
``st_tim_freq``       ``met.tim_freq``
``st_power``          ``met.power``
``st_coef_sat``       ``met.coef_sat``
``ev_lock``           s' = LOCKED and s is not LOCKED
``ev_lock_loss``      s = LOCKED and s' is not LOCKED
``ev_warm``           s' = WARM and s is not WARM
``ev_cold``           s' = COLD and s is not COLD
``ev_diverge``        the divergence run reached 256 in this symbol
``ev_phase_jump``     ``met.phase_jump``
``ev_phase_dir``      ``met.phase_dir``
``ev_phase_valid``    ``met.phase_dir_valid``
``ev_impulse``        ``gate.impulse`` and H = 0 (an impulse that starts a freeze)
====================  ==============================================================

``ev_lock``, ``ev_lock_loss``, ``ev_warm``, ``ev_cold`` and ``ev_diverge``
are 0 on a channel that is disabled at ``TSupWr``. Every field is 0 in a
cycle without a slot.

Output Beat
~~~~~~~~~~~

At ``TOut`` the unit sends the beat of the symbol with ``beat.valid``. The
soft outputs and level indices are those of the slicer result at ``TSlc``,
``ch`` is the channel of the slot and ``rsvd`` is 0. The flags are:

* ``locked`` = (s = LOCKED)
* ``first`` = ``slot.first``
* ``erasure`` = ``gate.freeze``
* ``phase_jump`` = ``met.phase_jump``
* ``drop`` = 0, set later by the queue

Default Thresholds
~~~~~~~~~~~~~~~~~~

The thresholds follow from the lock MER X of each constellation. The save
level is X + 2 dB, and loss of lock is declared at the short error power of
an MER of X - 3 dB. The short error power of an MER of Y dB is
``err_short`` = Es 4096 10^(-Y/10), rounded to the nearest integer. The
field ``acq_err`` is no longer used.

The following table gives the defaults of ``cfg.lock`` for each
constellation.

=========  ====  ============  ============  ============
Code       M     lock_mer      save_mer      loss_err
=========  ====  ============  ============  ============
0          16    3840 (15 dB)  4352 (17 dB)  2584
1          32    4608 (18 dB)  5120 (20 dB)  2591
2          64    5376 (21 dB)  5888 (23 dB)  2727
3          128   6144 (24 dB)  6656 (26 dB)  2668
4          256   6912 (27 dB)  7424 (29 dB)  2772
=========  ====  ============  ============  ============

Lock Time Bound
~~~~~~~~~~~~~~~

On plain AWGN at zero carrier offset, at the Es/N0 of the SER tests and
within 400 ppm of the nominal symbol rate, the first sweep position is the
right one. A lock in the first attempt then takes the ACQUIRE time up to
the hand-over plus the TRACK time up to the first window at the lock MER.
The ACQUIRE time lasts at least the 2,048-symbol minimum and, at 16-, 64-
and 256-QAM, the frequency detector's lock run. The following table gives
the bound of a lock in the first attempt for each constellation, counted in
symbols from the channel's first symbol in ACQUIRE to the first symbol with
the state LOCKED. At 32- and 128-QAM the hand-over does not wait for the
detector, so their bounds follow from the same terms as those of 16- and
64-QAM. The bound holds when the blind equalizer reaches the hand-over MER
within these terms. A slower blind equalizer lengthens ACQUIRE, with no
fixed bound: a 64-QAM channel at 7 MBd and 23.7 dB stayed below the
hand-over MER until symbol 13,312 and locked after 14,337 (bit-exact model,
outside the make targets; the design agrees with it over the first 3,300
symbols).

=========  ====  ================
Code       M     Lock time bound
=========  ====  ================
0          16    8,192
1          32    8,192
2          64    12,288
3          128   12,288
4          256   16,384
=========  ====  ================

A channel that enters TRACK with an unconverged output can instead settle
in the false decision-directed equilibrium of the Transitions section. It
then falls back to ACQUIRE at the first window with t >= 3072 (t >= 4096 at
256-QAM) and starts a new attempt, so each fall-back adds the ACQUIRE time
of the failed attempt and less than 4,096 symbols of TRACK (5,120 at
256-QAM) to the lock time.

Every constellation uses ``track_timeout`` = 32 (8,192 symbols),
``hangover`` = 48 symbols, which covers the matched filter, the FFE and
the DFE line, and ``imp_shift`` = 3, a short power 9 dB above the long
average.

Interfaces
~~~~~~~~~~

The unit connects to the engine through the interfaces below.

==========  ==========================  ========  =================================
Port        Interface                   Cycle     Content
==========  ==========================  ========  =================================
``slot``    ``tqm_slot_if.dst``         0         slot descriptor
``gate``    ``tqm_gate_if.dst``         24        freeze, impulse and loss
``seg``     ``tqm_seg_if.unit``         41, 54    context read data and write
``slc``     ``tqm_slc_if.dst``          45        soft outputs and levels
``met``     ``tqm_met_if.sup``          48        metrics of the symbol
``beat``    ``tqm_beat_if.src``         52        output beat
``mode``    ``tqm_mode_if.sup``         54        modes of the next symbol
``csr``     ``tqm_csr_if.sup``          54        status and events
==========  ==========================  ========  =================================

Pipeline
~~~~~~~~

The unit is a fixed-latency pipeline that accepts a slot every 4 cycles. The
following table gives the cycle after issue at which each step takes place.

======  ================================================================
Cycle   Step
======  ================================================================
41      context data, reset values on ``init``
45      slicer result captured
48      metrics captured, k of the band-edge check, C and S recoded
49      threshold comparisons, the four products of Vi and Vq in carry-save
        form
50      next state and counts, products of Vi and of Vq compressed
51      Vi and Vq summed
52      output beat, 106 Vi - 256 Vq and 106 Vi + 256 Vq in carry-save form
53      signs of both sides, ``band`` for the context write
54      mode flops, status, events and context write
======  ================================================================
