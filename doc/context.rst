=====================================
Tanzanite-QAM Context Unit
=====================================

.. sectnum::

The context unit (``tqm_ctx``) feeds the time-shared engine. It takes the
input stream of all channels into per-channel sample buffers, chooses the
channel of every slot, holds each channel's context segments between its
symbols, and queues the output beats of all channels onto the output stream.
Every rule below is stated per clock cycle, so that a cycle-exact model can be
written from it. Values named "at the start of cycle t" are register contents
before the clock edge that ends cycle t, and inputs are the values they carry
during cycle t. Every state update takes effect at the edge that ends the
cycle.

Interface
=========

The unit has flat stream ports and one interface to each neighbour. The
following table lists them.

==================  =========  ==============================================
Port                Direction  Use
==================  =========  ==============================================
``clk``             in         engine clock
``rst_n``           in         synchronous reset, active low
``s_valid``         in         input beat valid
``s_ready``         out        input beat accepted
``s_data[23:0]``    in         sample, I in bits 11:0, Q in bits 23:12
``s_id[3:0]``       in         channel of the sample
``m_valid``         out        output beat valid
``m_ready``         in         output beat taken
``m_data[39:0]``    out        output beat, ``beat_t``
``csr``             ctx        configuration, enables, restarts, events
``mode``            ctx        sequencer modes, restart, saved-valid flags
``slot``            src        slot descriptor at issue
``win``             buffer     interpolation windows
``need``            dst        samples consumed and needed per symbol
``beat``            dst        output beat of a symbol at ``TOut``
``seg_*``           store      context segments TIM, TIM line, AGC, EQ, EQ
                               line, COEF, CAR, SLC and SUP
==================  =========  ==============================================

The unit takes the parameters below.

==============  ============  ================================================
Parameter       Default       Meaning
==============  ============  ================================================
``TimW``        8             TIM segment width, bits
``LineW``       8             TIM line segment width
``AgcW``        8             AGC segment width
``EqW``         8             EQ segment width
``EqLineW``     8             EQ line segment width
``CoefRowW``    8             COEF row width (one of two rows per channel)
``CarW``        8             CAR segment width
``SlcW``        8             SLC segment width
``SupW``        8             SUP segment width
``Channels``    ``NumCh``     channels served, 2 to 16
==============  ============  ================================================

The top passes each unit's ``<Unit>CtxW`` as the segment width, and
``TimLineW`` as the TIM line width. Channel numbers are 0 to Channels - 1. An
input beat whose ``s_id`` is not below Channels is treated as a beat for a
disabled channel.

Slot Phase
==========

A free-running two-bit phase counter is reset to 0 and counts up by one every
cycle. Slots are issued only in phase 0 cycles, so the slot issued at cycle t0
passes its offset T (a ``T*`` constant of ``tqm_pkg``) in cycle t0 + T, whose
phase is T mod 4. Each part of the unit keeps a record of the last 14 issued
slots (channel, ``init``, ``restore``, ``save``) and looks up the slot that
passes an offset from this record. A strobe that arrives in a cycle where no
slot passes the corresponding offset is ignored.

Input Stage
===========

``s_ready`` is a register that is low in reset and high from the second
cycle after reset on. A beat is presented in cycle t when ``s_valid`` and ``s_ready`` are both
high. For channel c = ``s_id`` the beat is handled as follows.

* If c >= Channels or ``csr.enable[c]`` is low, the beat is discarded and
  ``csr.ev_disabled`` is high in cycle t + 1.
* Otherwise, if the balance of c at the start of cycle t is 32 and no restart
  of c runs in cycle t, the beat is discarded, ``csr.ev_overflow`` is high in
  cycle t + 1 and ``csr.ev_overflow_ch`` carries c in that cycle.
* Otherwise the beat is accepted. Its sample is written to the buffer of c at
  the write pointer of c, and the write pointer advances by one modulo 32.

The event outputs are low in every other cycle. ``csr.ev_overflow_ch`` holds
its last value while ``csr.ev_overflow`` is low.

Sample Buffer
=============

Each channel has a circular buffer of 32 samples of 24 bits (``smp_t``).
Sample index n of channel c is placed in bank n mod 4 at row
8c + floor(n / 4) mod 8. The four banks have one write port (the input
stage) and one read port (the windows) each, so the four samples of any
window are read in one cycle.

Each channel keeps the state in the table below. Every field is reset to 0.

==============  ======  =====================================================
State           Bits    Meaning
==============  ======  =====================================================
write pointer   5       index of the next sample to be written
read base       5       index of the oldest unconsumed sample
balance         7       signed, samples written minus samples consumed
need            5       samples the next symbol needs before it can issue
==============  ======  =====================================================

In a cycle without a restart of c, the balance becomes balance + a - u and
the read base becomes (read base + u) mod 32, where a is 1 when a beat of c
is accepted in that cycle and u is the consumed count of a need report for c
in that cycle (0 without one). Because the engine consumes no more samples
than it needed at issue, the balance stays within 0 to 32.

Windows
=======

The interpolator requests a window at ``TWinMid`` and at ``TWinOn`` of a slot
by raising ``win.req_valid`` with ``win.req_off``, the offset of the window's
first sample from the read base. For a request in cycle t by the slot of
channel c, ``win.rsp_valid`` is high in cycle t + 1, ``win.rsp_off`` equals
the request's offset, and ``win.rsp_smp[k]`` for k = 0 to 3 holds sample
(base + off + k) mod 32 of channel c, where base is the read base at the start
of cycle t. Sample 0 is the oldest. The samples are the buffer contents at the
start of cycle t, so a sample written in cycle t is not seen. A request with
no slot at ``TWinMid`` or ``TWinOn`` gets no response. ``win.rsp_valid`` is
low in every other cycle, and ``win.rsp_off`` and ``win.rsp_smp`` are then
undefined.

Need Report
===========

At ``TNeed`` of each slot the timing unit raises ``need.valid`` with
``need.consumed`` and ``need.need``. In that cycle the read base and balance
of the slot's channel advance by ``need.consumed`` as given in Section 4, and
the channel's need is set to ``need.need``.

Scheduler
=========

A channel c is ready in a phase 3 cycle t when all of the following hold,
each taken at the start of cycle t (``csr.enable`` during cycle t):

* ``csr.enable[c]`` is high,
* the configured flag of c is set (c has run its restart since reset),
* c is not in flight,
* no restart of c is pending and ``csr.restart_req[c]`` is low,
* the balance of c is at least its effective need.

The effective need is the stored need, except when the next slot of c will
carry ``init`` (its context flag is clear or ``mode.mode[c].state`` is
``SUP_COLD``). It is then the larger of the stored need and
usat(asr(2 x ``tim_step``, 24) + 3, 5) with ``tim_step`` from ``csr.cfg[c]``,
because a context-init slot starts from position 0 with the configured step
and the stored need was worked out for the context it discards.

Among the ready channels the scheduler picks the first one in the order
last + 1, last + 2, ..., last + Channels (modulo Channels), where last is the
channel of the last issue and is reset to Channels - 1. The pick is held in a
register. In the following phase 0 cycle the picked channel is issued when
``csr.enable`` of it is still high and no restart of it is pending or
requested in that cycle, and no slot is issued otherwise. At most one channel
issues per slot.

At issue ``slot.valid`` is high for exactly one cycle and ``slot.slot``
carries the descriptor below, built from the values in the issue cycle.

===========  ================================================================
Field        Value
===========  ================================================================
``ch``       issued channel c
``seq``      symbol count of c since its restart, 16 bits, wrapping
``init``     context flag of c is clear, or ``mode.mode[c].state`` is
             ``SUP_COLD``
``restore``  ``mode.restore[c]``
``save``     ``mode.save[c]``
``first``    the first-pending flag of c is set, or ``mode.first[c]`` is high
``mode``     ``mode.mode[c]``
``cfg``      ``csr.cfg[c]``
===========  ================================================================

At the end of the issue cycle the symbol count of c increments, the context
flag of c is set, the first-pending flag of c is cleared, last becomes c, and
c is in flight. The in-flight flag of c
is cleared at the end of cycle t0 + ``TLastWr`` (54). The earliest next issue
of c is therefore at t0 + ``LWb`` (56). All ``slot.slot`` fields are undefined
while ``slot.valid`` is low.

Restart
=======

A restart brings a channel back to an empty buffer and a cold context.
``csr.restart_req[c]`` sets the pending flag of c at the end of the cycle in
which it is high (the register block also raises it when a channel is
enabled). The restart of c runs in cycle t when, at the start of t, the
pending flag of c is set and c is not in flight, and c is not issued in cycle
t. A pick of c made before the request arrived is cancelled at issue, so
the restart never waits behind a slot picked after it was requested.

In the restart cycle the following take place.

* The balance of c becomes 1 when a beat of c is accepted in that cycle and 0
  otherwise, and the read base becomes the write pointer at the start of the
  cycle. The buffer is flushed, and a beat accepted in the restart cycle is
  kept as the first sample after it.
* The context flag and the saved-valid flag of c are cleared, the symbol count
  of c becomes 0, and the configured and first-pending flags of c are set.
* The need of c becomes usat(asr(2 x ``tim_step``, 24) + 3, 5), with
  ``tim_step`` from ``csr.cfg_shadow[c]``.
* ``csr.restart_done[c]`` and ``mode.restart[c]`` are high for this cycle
  only. The register block copies the shadow configuration to the active one
  in this cycle.
* The pending flag is cleared, unless ``csr.restart_req[c]`` is high again in
  the same cycle, in which case it stays set and a second restart follows.

The balance full test of the input stage is skipped in the restart cycle, so
the accepted beat is always kept. A disabled channel is never issued and its
beats are discarded, but its restart still runs.

Context Store
=============

Each unit's context is held in one segment, with one row per channel. The
timing and equalizer units have a second segment (TIM line, EQ line) for
their delay lines, which is read just before the lines are needed and written
back as soon as the new lines are formed, so the lines are not carried
through the pipeline to the write of the loop state. A unit never supplies a row. The store writes
a segment at the row of the channel that its own slot record names for the
segment's write cycle, so a slot can touch no other channel's context.

Segments
--------

The segments and their offsets are listed below. The read address is applied
at the read offset R, and ``rd_valid`` is high with ``rd_data`` in cycle
t0 + R + 1. The write takes place at the write offset W when the unit raises
``wr_valid`` in cycle t0 + W, and ``wr_valid`` in any other cycle is ignored.

=========  ===========  ================  ============  =======================
Segment    Read offset  Write offset      Rows          Storage
=========  ===========  ================  ============  =======================
TIM        0            38                Channels      flops
TIM line   17 (ph 1)    19 (ph 3)         Channels      single-port RAM
CAR        1 (ph 1)     52 (ph 0)         Channels      single-port RAM
AGC        12           34                Channels      flops
EQ         22           51                Channels      flops
EQ line    22 (ph 2)    31 (ph 3)         Channels      single-port RAM
COEF       23 (ph 3)    32, 33 (ph 0,1)   2 Channels    single-port RAM
SLC        34           50                Channels      flops
SUP        40           54                Channels      flops
=========  ===========  ================  ============  =======================

A single-port RAM is read and written on distinct slot phases, so a read and
a write never meet in one cycle. Rows are not reset. ``rd_data`` is the row
as left by the last write before the read cycle, and on an init slot the unit
ignores it. ``rd_valid`` is low and ``rd_data`` undefined in every other
cycle.

Coefficient Rows
----------------

COEF has a live row (row c) and a saved row (row Channels + c) per channel.

* The read at ``TCoefRd`` takes the saved row when the slot has ``restore``
  set, and the live row otherwise.
* The write at ``TCoefWr`` goes to the live row.
* On a slot with ``save`` or ``init`` set, the data written at ``TCoefWr`` is
  written to the saved row at ``TCoefSave``. Nothing is written there when
  ``wr_valid`` was low at ``TCoefWr``.

Saved-Valid Flag
----------------

Each channel has a saved-valid flag, reset to 0 and exported on
``mode.saved_valid``. At ``TCoefSave`` of a slot with ``save`` set the flag is
set, and otherwise at ``TCoefSave`` of a slot with ``init`` set it is cleared.
A restart also clears it.

Output Queues
=============

Each channel has a queue of ``OutQDepth`` (8) beats. All queues share one
one-read one-write array of 8 Channels entries of 40 bits, and queue c holds
entries 8c to 8c + 7. Each queue keeps a write pointer, a read pointer and a
count, all reset to 0, and a drop-pending flag, reset to 0. A restart leaves
the queues and the drop-pending flag unchanged.

Queue Write
-----------

At ``TOut`` the sequencer delivers the beat of the slot's channel c with
``beat.valid``. When the count of c at the start of the cycle is 8, the beat
is discarded, ``csr.ev_drop`` is high in the next cycle with
``csr.ev_drop_ch`` = c, and the drop-pending flag of c is set. Otherwise the
beat is written at the write pointer of c with two fields replaced:
``ch`` = c and ``flags.drop`` = the drop-pending flag of c. The drop-pending
flag is then cleared. Every other field is stored as delivered.

Queue Read
----------

The read side moves beats from the queues to a two-entry output stage.
``m_valid`` and ``m_data`` are driven by the head register of that stage, and
a second register catches a beat arriving while the head is held. In cycle t
a queue read is started when fewer than two beats are held or under way,
counting a beat taken in cycle t (``m_valid`` and ``m_ready`` both high) as
gone. The read serves the first queue with a non-zero count in the order
last + 1, ..., last + Channels, where last is the last channel served (reset
to Channels - 1). Its read pointer advances and its count drops by one at the
end of cycle t, and the beat reaches the output stage at the end of cycle
t + 1.

A beat written in cycle t can be read from cycle t + 1 on. Beats of one
channel leave in the order written. ``m_data`` holds its value while
``m_valid`` is high and ``m_ready`` is low.

Reset
=====

Reset is synchronous and active low. While ``rst_n`` is low, ``s_ready``,
``m_valid``, ``slot.valid``, ``win.rsp_valid``, every ``rd_valid``, and every
event and restart strobe are low. Every pointer, balance, need, count, flag,
pending request, in-flight flag, slot record and arbiter pointer takes its
reset value. The contents of the sample buffers, segments and queues are not
reset.

Memories
========

Every array sits behind a wrapper in ``rtl/common``. An array of at most 4,096
bits is built from flops inside the wrapper. A larger single-port array uses
``fakeram7_64x256`` for up to 64 rows or ``fakeram7_256x256`` for up to 256
rows, with as many macros side by side as its width needs. A larger
one-read one-write array uses ``fakeregfile_128x64`` for up to 128 rows in
the same way. Read data appears one cycle after the read address, and a read
of a row written in the same cycle returns the old contents.

A flop array holds each write in a register for one cycle before the row is
written, so the write data of a unit does not fan out to every row in the
cycle that forms it. A read of the held row is served from the register, so
the held write is never visible at the ports.

The arrays of a 16-channel build map as follows.

=============  =======================  =====================================
Array          Size                     Implementation
=============  =======================  =====================================
sample banks   4 x 128 x 24             flops, one-read one-write
TIM line       16 x ``LineW``           ``fakeram7_64x256``, 3 macros for
                                        736 bits
EQ             16 x ``EqW``             ``fakeram7_64x256`` when over 4,096
EQ line        16 x ``EqLineW``         ``fakeram7_64x256``, 4 macros for
                                        992 bits
CAR            16 x ``CarW``            ``fakeram7_64x256`` when over 4,096
COEF           32 x ``CoefRowW``        ``fakeram7_64x256``, 8 macros for
                                        1,920 bits
TIM, AGC,      16 x width               flops
SLC, SUP
queues         128 x 40                 ``fakeregfile_128x64``
=============  =======================  =====================================

Verification
============

A checker bound to ``tqm_ctx`` asserts the stream handshakes, the issue
spacing of 56 cycles per channel, the write row of every segment, a balance
within 0 to 32, sample conservation per channel (accepted = consumed +
balance + flushed), the RAM phase rule, the queue bounds, and the order of
each channel's beats on the output. A formal proof at two and at three
channels (both in CI), with every input free and two-bit segments in flop
arrays, shows that slots issue only in phase 0, that a channel issues no
sooner than 56 cycles after its last issue, and that context is isolated. For
isolation one freely chosen channel is watched, and every segment read of it
(the saved COEF row on a restore slot) must return what its own last slot
wrote, while ``rd_valid`` follows the segment's read offset and
``mode.saved_valid`` follows Section 9.3. The checker holds a concurrent
assertion for each proved property as well, checked on every channel in the
unit testbench.
