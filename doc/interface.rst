======================================
Tanzanite-QAM Interface Specification
======================================

.. sectnum::

Tanzanite-QAM demodulates 16 single-carrier QAM channels in one time-shared
engine. Samples of all channels arrive interleaved on one AXI4-Stream input,
each symbol leaves as one beat on one AXI4-Stream output, and software
controls the block through an APB4 slave with one level interrupt. The block
has one clock and one synchronous reset. The datapath is specified in the
Datapath Specification, and the scheduler, sample buffer and output queues in
the Context and Scheduling chapter.

Ports
=====

All ports belong to the clock ``clk`` (480 MHz nominal). The table lists them.

=================  =====  =========  ===============================================
Port               Width  Direction  Description
=================  =====  =========  ===============================================
clk                1      in         clock
rst_n              1      in         synchronous reset, active low
s_axis_tvalid      1      in         input beat valid
s_axis_tready      1      out        high whenever the block is out of reset
s_axis_tdata       24     in         I in bits 11:0, Q in bits 23:12
s_axis_tid         4      in         channel of the sample
m_axis_tvalid      1      out        output beat valid
m_axis_tready      1      in         output beat accepted
m_axis_tdata       40     out        output beat, Section 4
psel               1      in         APB select
penable            1      in         APB enable
pwrite             1      in         APB write
paddr              12     in         APB byte address
pwdata             32     in         APB write data
pstrb              4      in         APB write strobes
pprot              3      in         APB protection, ignored
prdata             32     out        APB read data
pready             1      out        APB ready
pslverr            1      out        APB error
irq                1      out        level interrupt, active high
=================  =====  =========  ===============================================

The build parameters are ``CrossEn`` (32-QAM and 128-QAM cross
constellations) and ``SnapshotEn`` (snapshot port). Both default to 1. The
reduced builds set them to 0 with the defines ``TQM_NO_CROSS`` and
``TQM_NO_SNAPSHOT``.

Reset
=====

The block is in reset in every cycle that ends with a rising clock edge at
which ``rst_n`` is low, and it leaves reset at the first rising edge at which
``rst_n`` is high. ``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq``
are each driven by a flop gated by ``rst_n``. They are low while the block is
in reset, so no port accepts or presents a transfer then. Every register takes
its reset value and every channel is disabled, with empty sample buffers and
output queues. The context RAMs are not cleared. A channel's context is marked
invalid, so its first slot after the next restart starts from the reset values
of every unit.

From the cycle after the first edge with ``rst_n`` high, ``s_axis_tready`` and
``pready`` are high. An APB access whose setup phase falls in the first cycle
of that kind completes in the next cycle, an input beat is accepted (and
discarded, because every channel is disabled), and the output is idle. An APB
access phase that meets the last cycle of reset is extended by one wait state.

Input Stream
============

The input never stalls. A beat is accepted in every cycle in which
``s_axis_tvalid`` is high and the block is out of reset. I and Q are 12-bit
two's complement values. The aggregate rate may reach one beat per cycle, and
each channel's rate Fs must lie between 2.5 times its symbol rate and 20 Msps.
Each channel's symbol rate must be at most 7 MBd plus 400 ppm. At that limit
the 16 channels take 93.4% of the slots, and the margin lets a channel catch
up after a late slot. Rates above it can overflow the sample buffers.
A beat is discarded and counted when its channel is disabled (global counter)
or when its channel's sample buffer holds 32 samples (per-channel overflow
counter, sticky status and interrupt cause).

Each channel must be band-limited to its own occupied band, about (1 + alpha)
times its symbol rate, before it reaches the block. The interpolator assumes
it, so noise or interference outside that band would fold into the signal.

Output Stream
=============

Every demodulated symbol produces one beat, written into its channel's output
queue of 8 beats. Non-empty queues are served round robin. Beats of one
channel leave in symbol order, while beats of different channels interleave in
an order that depends on the traffic. ``m_axis_tdata`` is stable while
``m_axis_tvalid`` is high and ``m_axis_tready`` is low. When a symbol finds its
queue full it is discarded, the channel's drop counter increments, and the
next beat of that channel that enters the queue carries DROP.

The beat holds the fields below.

=======  ==========  =========================================================
Bits     Field       Description
=======  ==========  =========================================================
9:0      SOFT_I      soft I, two's complement, scale per constellation
19:10    SOFT_Q      soft Q
23:20    LEVEL_I     decided I level index, 0 for the most negative level
27:24    LEVEL_Q     decided Q level index
31:28    CHANNEL     channel of the symbol
32       LOCKED      the channel was LOCKED when the symbol was issued
33       DROP        symbols of this channel were dropped just before this one
34       ERASURE     the symbol was produced during an impulse freeze
35       PHASE_JUMP  a 90-degree carrier phase jump was detected
36       FIRST       first symbol after a restart or a reacquisition
39:37    reserved    zero
=======  ==========  =========================================================

The level index of a component with decided odd level a is (a + L - 1) / 2,
where L is the number of levels per axis of the constellation. The soft value
is the equalized sample divided by 2 to the power of the constellation's soft
shift, rounded and saturated to 10 bits. The Datapath Specification gives both
constants.

Registers
=========

Every register is 32 bits wide and accessed as a whole word. Accesses take no
wait state, so ``pready`` is high in the access phase. A write with any strobe
low, a write to a read-only register, a read of a write-only register, and any
access to an unmapped address complete with ``pslverr`` and change nothing,
and such a read returns zero. An address whose two low bits are not zero is
unmapped. A write of an unsupported value is refused in the same way.
Reserved bits read as zero, and a write ignores them. A write takes effect
at the clock edge that ends its access phase.

Map
---

The address map has four regions.

=============  ==============================  =========================
Address        Region                          Stride
=============  ==============================  =========================
0x000..0x0FF   global registers                4
0x100..0x1FF   matched-filter banks            0x40 per bank
0x400..0x7FF   channel configuration (shadow)  0x40 per channel
0x800..0xBFF   channel status and counters     0x40 per channel
0xC00..0xDFF   snapshot window                 4
=============  ==============================  =========================

Global Registers
----------------

The global registers are listed below.

======  ===========  ======  ==========  =====================================
Offset  Name         Access  Reset       Description
======  ===========  ======  ==========  =====================================
0x000   ID           RO      0x5451414D  block identifier
0x004   BUILD        RO      see text    bit 0 CrossEn, bit 1 SnapshotEn,
                                         bits 15:8 number of channels (16)
0x008   CH_ENABLE    RW      0x0000      bit c enables channel c
0x00C   CH_RESTART   W1S     0x0000      bit c requests a restart of channel c,
                                         reads the pending restarts
0x010   IRQ_STATUS   W1C     0x000       interrupt causes, Section 5.6
0x014   IRQ_ENABLE   RW      0x000       interrupt cause enables
0x018   IRQ_SET      WO      none        writing 1 sets the cause
0x01C   DIS_COUNT    RC      0x0000      samples received for disabled
                                         channels, saturating at 0xFFFF
0x020   SNAP_CTRL    RW      0x0000      snapshot control, Section 5.7
0x024   SNAP_STATUS  RO      0x0000      snapshot status, Section 5.7
======  ===========  ======  ==========  =====================================

Setting a bit of CH_ENABLE that was clear also requests a restart of that
channel. Clearing it disables the channel at once: the channel is issued no
more, a slot already in flight completes and its beat is delivered, and later
samples of the channel are discarded.

RC registers are counters cleared by a write of any value.

Matched-Filter Banks
--------------------

Bank b (0 to 3) holds 12 coefficients at 0x100 + 0x40 b + 4 k (k = 0 to 11),
each a 16-bit signed value in bits 15:0 with 1.0 at 2^15. Tap k and tap 23 - k
of the 24-tap filter use coefficient k. The reset values are root-raised-cosine
filters with roll-off 0.12, 0.15, 0.18 and 0.25 for banks 0 to 3, given in the
Datapath Specification. A channel reads its bank while its slots run, so a bank
must be rewritten only while no enabled channel selects it. Otherwise the
symbol at which the new values take effect is not specified.

Channel Configuration
---------------------

Channel c has 12 configuration words at 0x400 + 0x40 c. Writes go to a shadow
copy, which reads back. The channel works from an active copy that is loaded
from the shadow copy in the cycle in which the channel's restart runs, so a
configuration change takes effect at the next restart and never alters a
symbol in flight or a running channel. The words are listed below.

======  ============  ===========================================  ============
Offset  Name          Fields                                       Reset
======  ============  ===========================================  ============
0x00    MODE          2:0 QAM, 5:4 MF_BANK, 11:8 MAIN_TAP,         0x16200404
                      23:16 DFE_LIMIT, 28:24 DFE_CMA_SHIFT
0x04    TIM_STEP      31:0 Fs/(2 Rs), unsigned, 2^24 per sample    0x02000000
0x08    RATE_RATIO    15:0 Rs/Fs, unsigned, 2^16 = 1               0x00004000
0x0C    TIM_GAIN      4:0 KP_SHIFT, 12:8 KI_SHIFT,                 0x120A1008
                      20:16 KP_LOCK_SHIFT, 28:24 KI_LOCK_SHIFT
0x10    CAR_GAIN      7:0 KP_MANT, 12:8 KP_SHIFT, 23:16 KI_MANT,   0x0BE00CA5
                      28:24 KI_SHIFT
0x14    ADAPT         4:0 MU_CMA_SHIFT, 9:5 MU_FFE_SHIFT,          0x1F0A19D0
                      14:10 MU_DFE_SHIFT, 19:16 AGC_SHIFT,
                      28:24 OFFLOAD_SHIFT
0x18    LOCK_MER      15:0 LOCK_MER, 31:16 SAVE_MER (Q8.8 dB)      0x1D001B00
0x1C    LOCK_ERR      15:0 ACQ_ERR, 31:16 LOSS_ERR                 0x0AD40DA2
0x20    TIMEOUT       15:0 TRACK_TIMEOUT, units of 256 symbols     0x00000020
0x24    SWEEP_RANGE   15:0 RANGE, 31:16 STEP                       0x00000000
0x28    SWEEP_DWELL   15:0 DWELL, units of 16 symbols              0x00000000
0x2C    FREEZE        3:0 IMP_SHIFT, 15:4 MAX_LEN, 23:16 HANGOVER  0x00304003
======  ============  ===========================================  ============

The reset values are the presets of the reset mode, 256-QAM on matched-filter
bank 0 at Fs/Rs of 4, as the unit chapters of the Datapath Specification give
them, except MAIN_TAP and DFE_CMA_SHIFT, whose reset values (4 and 22) are no
preset and which software writes from the presets for its symbol rate.
SWEEP_RANGE and SWEEP_DWELL reset to 0, which holds the sweep offset at 0,
and not to the default sweep. QAM codes are 0 for 16-QAM, 1 for 32-QAM, 2
for 64-QAM, 3 for 128-QAM and 4 for 256-QAM. A write of MODE with QAM above
4, or with 1 or 3 in a build without the cross constellations, is refused
with ``pslverr``. A write of TIM_STEP outside 1.25 to 10 samples
(0x01400000 to 0x0A000000) is refused in the same way. CAR_GAIN holds the carrier loop preset for w_n T = 0.015, which
the carrier unit widens in LOCKED and WARM by its own shift changes. ACQ_ERR
reads back as written, but the sequencer no longer uses it. The unit chapters
of the Datapath Specification give the meaning of every field and the presets
that software writes for each symbol rate and constellation.

Channel Status and Counters
---------------------------

Channel c has the status words below at 0x800 + 0x40 c. The status words are
refreshed as each symbol of the channel passes the sequencer.

======  ===========  ======  ==============================================
Offset  Name         Access  Description
======  ===========  ======  ==============================================
0x00    STATE        RO      2:0 sequencer state, 4 LOCKED, 5 SAVED_VALID,
                             6 ENABLED, 7 RESTART_PENDING, 8 direction
                             of the last phase jump (1 for +90 degrees),
                             9 DIR_VALID (1 when bit 8 holds a valid
                             direction of the last phase jump)
0x04    MER          RO      15:0 MER of the last complete window, Q8.8 dB
0x08    CAR_FREQ     RO      fine carrier frequency, Datapath Specification
0x0C    TIM_FREQ     RO      timing loop integrator
0x10    POWER        RO      15:0 long-term input power, log scale
0x14    STICKY       W1C     0 input overflow, 1 output drop,
                             2 coefficient saturation, 3 lock lost,
                             4 impulse
0x18    DROPS        RC      output symbols dropped
0x1C    OVERFLOWS    RC      input samples discarded on a full buffer
0x20    LOCK_LOSS    RC      LOCKED to any other state
0x24    WARM         RC      warm reacquisitions
0x28    COLD         RC      cold reacquisitions
0x2C    DIVERGE      RC      equalizer divergences
0x30    PHASE_JUMP   RC      90-degree phase jumps
0x34    IMPULSE      RC      impulse bursts (freeze starts)
0x38    LOCKS        RC      entries into LOCKED
======  ===========  ======  ==============================================

Every counter is 16 bits wide in bits 15:0 and saturates at 0xFFFF. Sequencer
states are 0 OFF, 1 ACQUIRE, 2 TRACK, 3 LOCKED, 4 WARM and 5 COLD.

Interrupts
----------

IRQ_STATUS collects one cause per event type over all channels, and the
channel's STICKY word and counters tell which channel raised it. ``irq`` is
high while any cause is set and enabled. It is registered, so it follows a
cause by one cycle. After a write of IRQ_STATUS, IRQ_ENABLE or IRQ_SET it
takes its new level from the second cycle after the access phase.

===  ============  ======================================================
Bit  Cause         Set by
===  ============  ======================================================
0    IN_OVERFLOW   an input sample discarded on a full buffer
1    OUT_DROP      an output symbol dropped on a full queue
2    LOCK          a channel entering LOCKED
3    LOCK_LOSS     a channel leaving LOCKED
4    REACQUIRE     a warm or cold reacquisition
5    DIVERGE       an equalizer divergence
6    PHASE_JUMP    a 90-degree phase jump
7    IMPULSE       the start of an impulse freeze
8    SATURATE      an equalizer coefficient saturating
9    SNAP_DONE     a snapshot capture completing
===  ============  ======================================================

Snapshot
--------

The snapshot captures the equalizer taps and the next 32 soft symbols of one
channel as its slots pass, so software can plot a constellation and the tap
profile without stopping the channel. Writing SNAP_CTRL with START set selects
the channel and arms the capture. The next slot of that channel to write its
coefficients fills the tap words, and the next 32 beats of the channel that
reach the output queues fill the symbol words (a beat dropped on a full queue
is still captured). SNAP_STATUS then shows DONE and the SNAP_DONE interrupt
cause is set. While a capture runs, a write of SNAP_CTRL changes CHANNEL
only, and the capture keeps its channel.

The snapshot registers are listed below.

=============  ===========  ======  ====================================================
Address        Name         Access  Fields
=============  ===========  ======  ====================================================
0x020          SNAP_CTRL    RW      3:0 CHANNEL, 8 START (write 1 to arm, reads 0)
0x024          SNAP_STATUS  RO      0 BUSY, 1 DONE, 13:8 symbols captured
0xC00..0xC3C   SNAP_FFE     RO      FFE tap k at 0xC00 + 4 k, Q in 31:16, I in 15:0
0xC40..0xC9C   SNAP_DFE     RO      DFE tap k at 0xC40 + 4 k, same layout
0xCA0..0xD1C   SNAP_SOFT    RO      symbol k at 0xCA0 + 4 k, soft Q in 25:16,
                                    soft I in 9:0
0xD20..0xDFC   reserved     RO      zero
=============  ===========  ======  ====================================================

A tap word holds the 16-bit filter coefficient (1.0 is 2^12), as the Datapath
Specification defines it. BUSY clears in the cycle in which DONE sets, and
DONE clears at the next START. Every word reads zero after reset. In a build
without the snapshot port (``SnapshotEn`` = 0), every snapshot register and
window word reads as zero and writes to SNAP_CTRL have no effect. Writes to
the window complete with ``pslverr`` in every build.

Requests That Meet
==================

Where two requests meet on one register or resource in the same cycle, the
outcome is fixed as follows.

* A counter event and a write that clears the counter: the counter becomes 1.
* An interrupt event and a W1C of the same cause: the cause stays set.
* A write of IRQ_SET and a W1C of the same cause in one cycle cannot happen,
  because they are separate registers on one APB port.
* A restart request and a read of the channel's STATE: RESTART_PENDING reads
  set from the cycle after the write that requests the restart until the
  restart has run.
* A restart request while the channel is in flight: the restart waits until
  the slot has written back, and runs in the first cycle in which the channel
  is neither in flight nor being issued. Requests that arrive while one is
  pending merge with it.
* A configuration write while a slot of the channel is in flight: the write
  changes the shadow copy only. The slot and every later slot use the active
  copy until the next restart.
* A configuration write in the cycle in which the channel's restart runs: the
  active copy takes the shadow value from before the write, and the write
  waits in the shadow copy for the next restart. Software that reconfigures a
  channel writes the shadow words first, requests the restart, and may poll
  RESTART_PENDING in the channel's STATE word until it clears.
* Setting a channel's enable bit: the restart request takes effect in the same
  cycle as the enable, so the channel never runs a slot on its old context.
* An input beat for a channel in the cycle in which its restart runs: the beat
  is kept as the first sample after the flush. Beats accepted before that
  cycle are flushed.
* Disabling a channel while its restart is pending: the restart still runs,
  and the channel stays idle until it is enabled again, which requests a new
  restart.
* A write of a matched-filter bank that an enabled channel selects: the symbol
  at which the new values take effect is not specified.

Errors and Limits
=================

The table gives the outcome of every abnormal event.

=====================================  =========================  ================================
Event                                  Action                     Report
=====================================  =========================  ================================
Sample for a full channel buffer       sample discarded           OVERFLOWS, STICKY bit 0,
                                                                  IN_OVERFLOW
Sample for a disabled channel          sample discarded           DIS_COUNT
Output queue full at write             symbol discarded           DROPS, STICKY bit 1, DROP on the
                                                                  next beat, OUT_DROP
Unsupported constellation written      register unchanged         ``pslverr``
Unmapped address, read-only write or   no effect, reads 0         ``pslverr``
partial strobe
Restart of a channel                   issue masked until it      FIRST on its next beat
                                       runs, buffer flushed,
                                       context invalid
Coefficient saturation                 saturates, never wraps     STICKY bit 2, SATURATE
Loss of lock                           warm reacquisition when a  LOCK_LOSS, STICKY bit 3,
                                       save exists, cold          LOCK_LOSS cause, WARM or COLD,
                                       reacquisition otherwise    REACQUIRE
Equalizer divergence                   cold reacquisition         DIVERGE and COLD, DIVERGE and
                                                                  REACQUIRE
Impulse                                updates frozen, for at     IMPULSE, STICKY bit 4, ERASURE
                                       most ``max_len`` symbols   on the beats, IMPULSE cause
=====================================  =========================  ================================

Port Timing and Layout
======================

Port Timing
-----------

One SDC constrains the block for synthesis and for layout. Every port but
``clk`` has a minimum and a maximum delay against ``clk``, and ``rst_n`` is
timed like any data input because the reset is synchronous. The budgets are
given in the table below.

=====================  =====================  =====================
Constraint             Value                  Ports
=====================  =====================  =====================
Clock period           2083 ps (480 MHz)      ``clk``
Input delay, maximum   624.9 ps (30 %)        every input but clk
Input delay, minimum   20 ps                  every input but clk
Output delay, maximum  624.9 ps (30 %)        every output
Output delay, minimum  0 ps                   every output
Input drive            ``BUFx2_ASAP7_75t_R``  every input but clk
Output load            2.0 fF                 every output
=====================  =====================  =====================

The SDC holds no timing exception. Layout adds one, for a while: paths from
``rst_n`` are false during floorplan repair and global placement, because
the reset net reaches every register and has no buffer tree before
``repair_design`` builds one at resize. The exception is removed before the
floorplan SDC is written, and global placement writes no SDC, so every
later step times those paths in full.

Layout
------

``make pnr`` synthesizes each block named in ``PNR_BLOCKS`` (``tqm_top`` by
default) and takes it through the stock OpenROAD-flow-scripts ASAP7 flow to a
routed layout and GDS. The settings of every block come from
``syn/pnr/config.mk`` and the constraints from the SDC of the top. The whole
design is laid out as one block, with the nine units kept as modules from
synthesis to the routed netlist, so that each routed unit can be proved
against its RTL in place. Setup is repaired at the slow corner (WC) and hold
at the fast corner (BC) with a margin of 5 ps, and both are repaired again on
the extracted wires of the detailed route and checked at both corners. Each
unit has a clock root buffer ahead of the clock tree. The memory macros are
placed with a 2 um halo from the platform's LEF and Liberty views. The core
is sized for 40 % utilisation, because at 45 % the router left M4 spacing
faults against the power straps beside one RAM macro.

A block passes when the flow finishes, every signal net has a wire, the
router's wiring check finds no open, the router's DRC report is empty, every
supply shape and pin of the cells and macros is connected to the power grid
with every planned grid via placed, every top-level net of the routed netlist
has exactly one driver, and no worst setup or hold slack at WC or BC is
negative. A block that did not run, or whose synthesis failed, fails the
check, and the results of an earlier run are removed before a block starts.
``syn/pnr/pnr_report.py`` prints these figures for every block and fails on a
miss or on a figure that is missing or cannot be read. The routed netlist of
a block that finishes is copied to ``build/pnr/BLOCK/routed.v`` for the
equivalence check.

The table below gives the figures of the last layout that ``make pnr``
measured, on the RTL of this revision. Cells exclude taps, end caps and
fillers, and the area includes the 19 memory macros (18 RAMs and one
register file).

==============================  ============================================
Figure                          ``tqm_top``
==============================  ============================================
Verdict                         pass
Cells after routing             623,572
Hold buffers                    90,920
Memory macros                   19
Cell and macro area             111,781 um^2
Utilisation                     43.9 %
Worst setup slack, WC           +2.9 ps
Worst hold slack, WC            +34.4 ps
Worst setup slack, BC           +436.1 ps
Worst hold slack, BC            +16.2 ps
Router DRC violations           0
Unrouted nets                   0
Opens                           0
Netlist net faults              0
Power-grid faults               0
Run time                        1,623 s on four cores
==============================  ============================================
