=====================================
Murrelet-GNSS interface specification
=====================================

``mrl_top`` is a GPS L1 C/A baseband with 16 tracking channels, an FFT acquisition engine, hardware
tracking loops and a time unit. It runs on one clock, takes 2-bit samples at one fifth of the clock
rate, and is controlled through an APB4 slave with a 4 KiB register map. This document gives what
you see at the ports and in the registers. The front end, channel, loop, acquisition and handover
sections that follow give the arithmetic and the rules of those units.

Ports
=====

======================= ===== ===== =================================================================
Port                    Dir   Width Description
======================= ===== ===== =================================================================
``i_clk``               in    1     Clock, 81.84 MHz
``i_rst_n``             in    1     Synchronous reset, active low
``i_sample_valid``      in    1     Sample strobe, one cycle in five
``i_sample_i``          in    2     In-phase sample, sign-magnitude (bit 1 sign, bit 0 magnitude)
``i_sample_q``          in    2     Quadrature sample, used in the complex format only
``i_psel``              in    1     APB4 select
``i_penable``           in    1     APB4 enable
``i_pwrite``            in    1     APB4 write
``i_paddr``             in    12    APB4 byte address
``i_pwdata``            in    32    APB4 write data
``i_pstrb``             in    4     APB4 write strobes
``i_pprot``             in    3     APB4 protection, ignored
``o_prdata``            out   32    APB4 read data
``o_pready``            out   1     APB4 ready
``o_pslverr``           out   1     APB4 slave error
``o_irq``               out   1     Interrupt, active high level
``o_pps``               out   1     One pulse per second
``i_event``             in    1     Asynchronous time mark, rising edge
======================= ===== ===== =================================================================

Clock and reset
===============

Every register is clocked by ``i_clk``. ``i_rst_n`` is sampled at the rising edge of ``i_clk``. From
the first edge at which it is sampled low until the first edge at which it is sampled high, every
register, counter, FIFO and channel holds its reset value. In every cycle in which ``i_rst_n`` is
low, ``o_pready``, ``o_pps`` and ``o_irq`` are low, so no APB transfer completes.

Cycles are numbered by the cycle counter (``TIME_CYCLE``). It reads 0 in the first cycle after the
edge at which ``i_rst_n`` is sampled high and increments in every cycle after that. "Cycle ``u``"
below means the cycle in which the cycle counter holds ``u``. A signal is said to be high in cycle
``u`` when it is high during that cycle and is sampled at the edge that ends it. An APB access
completes in the cycle in which ``i_psel``, ``i_penable`` and ``o_pready`` are high, and its effects
are visible from the next cycle. The first APB access and the first sample after reset are served
normally.

Sample port
===========

``i_sample_valid`` must be high for one cycle in every five. ``mrl_fe`` accepts a strobe that comes
at least 5 cycles after the previously accepted one. A strobe less than 5 cycles after it is dropped,
counted in ``FE_OVERRUN_COUNT`` and flagged in ``INT_STATUS.SAMPLE_OVERRUN``. A strobe in a cycle in
which ``i_rst_n`` is low is ignored, and the first strobe after reset is always accepted.

Accepted samples are numbered from 0 after reset. This number is the sample index used by
channels, epochs and the acquisition engine. The cycle stamp of a sample is the cycle in which its
strobe was accepted. The mixed baseband sample reaches the channels exactly 2 cycles later
(``FE_LATENCY`` = 2), and this later cycle is called the baseband strobe of the sample. For a cycle
``u``, N(u) denotes the index of the first sample whose baseband strobe falls in a cycle later than
``u``. It equals the number of samples accepted in cycles up to ``u - 2``.

The sample format, decoding, IF mixing and the snapshot are specified in the front end section.

APB4 slave
==========

The slave follows the AMBA APB4 protocol with a 12-bit byte address. Accesses must be word aligned
(``i_paddr[1:0]`` is ignored). ``i_pprot`` is ignored. The address is registered in the setup phase,
so every access must have one, as the protocol requires. Read data is registered before it reaches
``o_prdata``, so every read takes at least one wait state. Writes complete without wait states
except the two commits and the handover request below.

=============================================== =========== ==================================
Access                                          Wait states ``o_pready`` high in access cycle
=============================================== =========== ==================================
Write, except the commits below                 0           1st
Write of ``PPS_PERIOD_HI`` or ``PPS_OFFSET_HI`` 2           3rd
Write of ``HO_REQUEST`` with ``START`` set      0 or 1      1st, or 2nd while the target's
                                                            result entry is being read
Read, except ``MEAS_DATA``                      1           2nd
Read of ``MEAS_DATA`` (measurement FIFO pop)    2           3rd
=============================================== =========== ==================================

A read takes its value, and makes its side effect (a holding register copy or a FIFO pop), in the
cycle before the one in which it completes. Its data is shown on ``o_prdata`` in the completing
cycle. "A read in cycle ``u``" below means the read whose value is taken in cycle ``u``, which is
the first access cycle for every read except ``MEAS_DATA``. A ``MEAS_DATA`` pop removes its word
at the end of its first access cycle and takes its value in the second.

``o_pslverr`` is high only together with ``o_pready``. An access is refused (``o_pslverr`` high) in
these cases, and a refused access changes nothing, not even a read side effect:

* an address outside every listed register, including the reserved region,
* a write to a read-only register,
* a write with ``i_pstrb`` other than ``4'b1111`` (sub-word writes are not supported),
* a write that a register's own rule refuses (given with the register).

A read of a refused address returns 0. A write-only register reads as zero without an error. Unused
bits of a register read as zero and ignore writes. ``o_prdata`` is 0 outside read access cycles.

A 64-bit value is read as two words. A read of its ``_LO`` word returns bits 31:0 and copies bits
63:32 into a holding register, and a read of its ``_HI`` word returns that holding register. Every
64-bit value has its own holding register, so you must read ``_LO`` first and then ``_HI`` to get a
consistent value. The pair is consistent even when the low word carries into the high word between
the two reads. Every holding register resets to 0, so a ``_HI`` read after reset and before the
first ``_LO`` read returns 0 (the reset value in the register tables).

Register map
============

================ ================ =================================================================
Range            Region           Contents
================ ================ =================================================================
0x000 to 0x03F   Global           identification, interrupts
0x040 to 0x0FF   Front end        sample format, IF, overrun count
0x100 to 0x17F   Time             counters, epochs, PPS
0x180 to 0x1FF   Event            event FIFO
0x200 to 0x2FF   Channels         command staging, command issue, channel status
0x300 to 0x3FF   Measurement      measurement FIFO
0x400 to 0x7FF   Loop             loop profiles, lock and bit-sync settings, loop status, data bits
0x800 to 0xBFF   Acquisition      search settings, status and result table
0xC00 to 0xDFF   Handover         handover target, request, settings and status
0xE00 to 0xFFF   Reserved         every access is refused
================ ================ =================================================================

The C header ``include/mrl_regs.h`` defines every offset below as ``MRL_<NAME>`` and every field as
``MRL_<NAME>_<FIELD>_MASK`` and ``MRL_<NAME>_<FIELD>_SHIFT``. The interrupt bits are
``MRL_INT_<BIT>_MASK`` and the record words ``MRL_REC_<WORD>``. Offsets in the header are absolute,
so the region base is already added. The loop registers carry the prefix ``LOOP_`` (for example
``MRL_LOOP_LOCK_CONFIG``), and the registers repeated per profile or per channel are macros with the
profile or channel as argument (``MRL_LOOP_PROFILE_ORDER(p)``, ``MRL_LOOP_CH_STATUS(c)``,
``MRL_CH_STATUS(c)``, ``MRL_HO_CH_STATUS(c)``, ``MRL_REC_CHANNEL(c)``).

Global registers
----------------

====== ============== ====== ============ ======================================================
Offset Name           Access Reset        Description
====== ============== ====== ============ ======================================================
0x000  ID             R      0x4D524C47   Identification ("MRLG")
0x004  VERSION        R      0x00010000   Version 1.0
0x008  SCRATCH        RW     0            Free for software
0x010  INT_STATUS     RW1C   0            Interrupt status, write 1 to clear
0x014  INT_ENABLE     RW     0            Interrupt enable
0x018  INT_PENDING    R      0            ``INT_STATUS & INT_ENABLE``
====== ============== ====== ============ ======================================================

Front end registers
-------------------

====== ================= ====== ======== ============================================================
Offset Name              Access Reset    Description
====== ================= ====== ======== ============================================================
0x040  FE_CONFIG         RW     0        Bit 0 ``FORMAT``: 0 real IF on ``i_sample_i``, 1 complex I/Q
0x044  FE_IF_STEP        RW     0        IF NCO step per sample (32 bits, 2^32 is the sample rate)
0x048  FE_OVERRUN_COUNT  R      0        Dropped strobes since reset, wraps at 2^32
====== ================= ====== ======== ============================================================

A change of ``FE_CONFIG`` or ``FE_IF_STEP`` takes effect from the first sample accepted after the
write completes.

Interrupts
==========

``INT_STATUS`` holds one bit per source. A bit is set by its source and cleared by writing 1 to it.
When a source sets a bit in the same cycle as a write clears it, the bit stays set. ``o_irq`` is high
while any bit of ``INT_STATUS & INT_ENABLE`` is set. A source that sets a bit in cycle ``u`` makes
it read 1 from cycle ``u + 1`` and raises ``o_irq`` (when enabled) in cycle ``u + 1``. Level sources set their bit in every cycle in which
their condition holds, so clearing one has no effect while the condition lasts.

=== ================ ======================================================================
Bit Name             Set when
=== ================ ======================================================================
0   ACQ_DONE         the acquisition engine finishes or aborts a search
1   HANDOVER_DONE    the handover unit pulses ``o_done`` (a channel was switched to track)
2   HANDOVER_FAILED  the handover unit pulses ``o_failed`` (weak signal or late start)
3   LOCK_LOST        a channel loses lock (see ``CH_LOCK_LOST``)
4   EPOCH_READY      the last word of a measurement record is written into the FIFO
5   MEAS_LEVEL       level: ``MEAS_LEVEL`` is at least ``MEAS_CONTROL.THRESHOLD`` and that is not 0
6   EVENT_LEVEL      level: ``EVENT_LEVEL`` is at least ``EVENT_CONTROL.THRESHOLD`` and that is not 0
7   BIT_LEVEL        level: the data-bit FIFO level is at least its threshold and that is not 0
8   PPS              a PPS edge is driven (the first cycle of the pulse)
9   EVENT            an event entry is written into the event FIFO
10  EPOCH_DROPPED    an epoch is dropped
11  EVENT_OVERFLOW   an event entry is dropped because the event FIFO is full
12  BIT_OVERFLOW     a data bit is dropped because the data-bit FIFO is full
13  LATE_START       a channel start is late (see ``CH_LATE_START``)
14  SAMPLE_OVERRUN   a sample strobe is dropped
=== ================ ======================================================================

Time registers
--------------

====== ================= ====== ============ ================================================
Offset Name              Access Reset        Description
====== ================= ====== ============ ================================================
0x100  TIME_CYCLE_LO     R      0            Cycle counter, bits 31:0
0x104  TIME_CYCLE_HI     R      0            Cycle counter, bits 63:32
0x108  TIME_SAMPLE_LO    R      0            Sample counter, bits 31:0
0x10C  TIME_SAMPLE_HI    R      0            Sample counter, bits 63:32
0x110  EPOCH_CONTROL     RW     0            Bit 0 ``PERIODIC``, bit 1 ``ONESHOT``
0x114  EPOCH_PERIOD      RW     16368        Period of the periodic schedule in samples
0x118  EPOCH_FIRST_LO    RW     0            First index of the periodic schedule, bits 31:0
0x11C  EPOCH_FIRST_HI    RW     0            First index of the periodic schedule, bits 63:32
0x120  EPOCH_ONESHOT_LO  RW     0            Index of the one-shot epoch, bits 31:0
0x124  EPOCH_ONESHOT_HI  RW     0            Index of the one-shot epoch, bits 63:32
0x128  EPOCH_SEQUENCE    R      0            Epochs that fell since reset, taken or dropped
0x12C  EPOCH_DROPPED     R      0            Epochs dropped since reset
0x130  EPOCH_NEXT_LO     R      0            Next index of the periodic schedule, bits 31:0
0x134  EPOCH_NEXT_HI     R      0            Next index of the periodic schedule, bits 63:32
0x140  PPS_CONTROL       RW     0            Bit 0 ``ENABLE``
0x144  PPS_STATUS        R      0            Bit 0 ``OUTPUT`` (level of ``o_pps``), bit 1 ``SCHEDULED``
0x148  PPS_WIDTH         RW     8184000      Pulse width in cycles (100 ms)
0x14C  PPS_GUARD         RW     81840        Guard time G in cycles (1 ms)
0x150  PPS_START_LO      RW     0            Cycle of the first edge, bits 31:0
0x154  PPS_START_HI      RW     0            Cycle of the first edge, bits 63:32
0x158  PPS_PERIOD_LO     RW     0xC7800000   Period, bits 31:0 (shadow on write)
0x15C  PPS_PERIOD_HI     RW     0x000004E0   Period, bits 47:32 (write commits)
0x160  PPS_OFFSET_LO     RW     0            Offset, bits 31:0 (shadow on write)
0x164  PPS_OFFSET_HI     RW     0            Offset, bits 47:32 (write commits)
0x168  PPS_NEXT_FRAC     R      0            Scheduled target, fraction bits 15:0
0x16C  PPS_NEXT_LO       R      0            Scheduled target, cycle bits 31:0
0x170  PPS_NEXT_HI       R      0            Scheduled target, cycle bits 63:32
0x174  PPS_EDGE_LO       R      0            Cycle of the last edge, bits 31:0
0x178  PPS_EDGE_HI       R      0            Cycle of the last edge, bits 63:32
0x17C  PPS_RESIDUAL      R      0            Residual of the last edge, bits 15:0
====== ================= ====== ============ ================================================

``TIME_SAMPLE`` holds the number of baseband strobes since reset, which is the index of the next
sample to reach the channels. A read in cycle ``u`` counts the strobes in cycles before ``u`` and not
a strobe in cycle ``u`` itself, so it returns N(``u - 1``). A read of ``PPS_NEXT_LO`` also copies ``PPS_NEXT_FRAC`` into a holding
register, so a read of ``PPS_NEXT_FRAC`` after ``PPS_NEXT_LO`` returns the fraction of the same
target.

Measurement epochs
==================

An epoch latches the state of every channel after one sample and writes it, with a header, into the
measurement FIFO as one record. Two schedules can place epochs:

* the periodic schedule places an epoch on index ``EPOCH_FIRST`` and on every ``EPOCH_PERIOD``
  samples after it,
* the one-shot schedule places one epoch on index ``EPOCH_ONESHOT``.

When both name the same sample, one epoch falls on it. ``EPOCH_CONTROL`` is judged against its value
in the access cycle ``w``:

* ``PERIODIC`` written 1 while it reads 0 starts the periodic schedule at ``EPOCH_FIRST``. The write
  is refused if ``EPOCH_FIRST`` is lower than N(w). Written 0, it stops the schedule. Written 1 while
  it reads 1, nothing changes.
* ``ONESHOT`` written 1 while it reads 0 arms the one-shot epoch at ``EPOCH_ONESHOT``. The write is
  refused if ``EPOCH_ONESHOT`` is lower than N(w). Written 0, it disarms it. The bit clears itself in
  the cycle after its epoch falls. While it reads 1, writes of ``EPOCH_ONESHOT_LO`` and
  ``EPOCH_ONESHOT_HI`` are refused.

A write of ``EPOCH_PERIOD`` below 32 is refused. A new period takes effect at the next step of the
schedule. ``EPOCH_NEXT`` shows the index of the next periodic epoch. It advances at the end of the
cycle in which a periodic epoch falls, so a read in that cycle still returns the index of that epoch.

An epoch falls on its sample's baseband strobe. It is taken unless one of these holds, in which case
it is dropped whole:

1. it is less than 32 samples after the last taken epoch (the minimum epoch spacing),
2. the measurement FIFO holds more than 170 words (256 minus one record of 86 words),
3. the latch bank is still busy with the previous record.

Case 3 cannot occur when case 1 holds off, because a record is copied in fewer than 32 sample
periods. A dropped epoch increments ``EPOCH_DROPPED`` and sets ``INT_STATUS.EPOCH_DROPPED``. Every
epoch, taken or dropped, increments ``EPOCH_SEQUENCE`` and advances the schedule that placed it.

Measurement records
-------------------

A record is 86 words: 6 header words and 5 words for each of the 16 channels, channel 0 first.

==== ================ ============================================================================
Word Name             Content
==== ================ ============================================================================
0    HEADER           Bit 31 ``VALID`` (1), bits 30:24 ``WORDS`` (86), bits 15:0 ``SEQUENCE``
1    DROPPED          ``EPOCH_DROPPED`` before this epoch
2    INDEX_LO         Sample index of the epoch, bits 31:0
3    INDEX_HI         Sample index of the epoch, bits 63:32
4    STAMP_LO         Cycle stamp of the epoch sample (its accepted strobe), bits 31:0
5    STAMP_HI         Cycle stamp, bits 63:32
==== ================ ============================================================================

``SEQUENCE`` is bits 15:0 of ``EPOCH_SEQUENCE`` before this epoch, so a gap in the sequence shows
dropped epochs. The five words of channel ``c`` start at word ``6 + 5c``:

==== ================= ===========================================================================
Word Name              Content
==== ================= ===========================================================================
0    STATE             Bits 9:0 ``CHIP``, 14:10 ``MS_IN_BIT``, 15 ``BIT_SYNCED``, 16 ``CODE_LOCK``,
                       17 ``CARRIER_LOCK``, 19:18 ``MODE``, 31:20 ``TAG``
1    BIT_COUNT         Bit counter
2    CODE_PHASE        Code NCO fraction
3    CARRIER_CYCLES    Accumulated carrier phase, whole cycles (signed)
4    CARRIER_PHASE     Accumulated carrier phase, fraction
==== ================= ===========================================================================

The values are the channel's state after it has processed the epoch sample, as given in the channel
section. A channel that is not running reports mode IDLE, its tag, and zero in every other field.

Measurement FIFO
----------------

====== ============== ====== ======= ===================================================================
Offset Name           Access Reset   Description
====== ============== ====== ======= ===================================================================
0x300  MEAS_DATA      R      0       Pops one word (two wait states)
0x304  MEAS_LEVEL     R      0       Words that can be popped (0 to 256)
0x308  MEAS_CONTROL   RW     0       Bits 8:0 ``THRESHOLD`` in words, bit 16 ``FLUSH`` (write 1, reads 0)
0x30C  MEAS_STATUS    R      0       Bit 0 ``COPYING``, bit 1 ``FLUSH_PENDING``
====== ============== ====== ======= ===================================================================

The FIFO holds 256 words, enough for two whole records. A record is copied into it one word per
cycle after all channels have latched the epoch, and the latch bank is released with its last word.
For an epoch taken on a baseband strobe in cycle ``b``, the first word is written in cycle ``b + 6``
and the last in cycle ``b + 91``. The record is being copied in exactly these cycles, which are the
cycles in which ``MEAS_STATUS.COPYING`` reads 1.
Words become visible in ``MEAS_LEVEL`` only when the whole record is in, so you always see whole
records. ``INT_STATUS.EPOCH_READY`` and ``MEAS_LEVEL`` change in the cycle after the last word is
written.

You read a record by reading ``MEAS_DATA`` 86 times. A pop of an empty FIFO returns 0, which is a
header word with ``VALID`` clear, and changes nothing. A pop removes its word at the end of its first
access cycle. In rule 2 above, the FIFO content counts every word written and not yet removed.

Writing ``FLUSH`` empties the FIFO. If no record is being copied, it takes effect in the access cycle,
and a record whose copy starts later lands whole (a flush in cycles ``b`` to ``b + 5`` keeps the
record of the epoch at ``b``). Otherwise it waits until the record's last word is written and then empties the FIFO, that record
included. ``FLUSH_PENDING`` is set while it waits. A pop while a flush waits returns the next word as
usual.

Events
======

``i_event`` passes through a two-stage synchronizer and a rising edge detector. It is sampled at
every clock edge, and an event is a high sample that follows a low sample. A sample taken at an
edge at which ``i_rst_n`` is sampled low never counts, so a level that is high at the edge at which
``i_rst_n`` is first sampled high is not an event, and the earliest stamp is 0. The stamp of an event
is the cycle in which ``i_event`` was first sampled high. ``i_event`` should stay high and low for
at least 2 cycles each, because a shorter pulse can be missed.

Events closer than 64 cycles are merged. An event with stamp ``s`` opens an entry. Every event with a
stamp from ``s + 1`` to ``s + 63`` increments the entry's ``MERGED`` field (saturating at 255) and
``EVENT_MERGED``, and adds no entry. ``EVENT_MERGED`` counts a merged event with stamp ``m`` from
cycle ``m + 3``. The entry is written into the event FIFO at the end of cycle
``s + 65``, so it can be popped from cycle ``s + 66``. An event with stamp ``s + 64`` or later opens
the next entry. When the FIFO is full, the entry is dropped, ``EVENT_DROPPED`` is incremented and
``INT_STATUS.EVENT_OVERFLOW`` is set. Otherwise ``INT_STATUS.EVENT`` is set.

====== ================= ====== ===== ======================================================================
Offset Name              Access Reset Description
====== ================= ====== ===== ======================================================================
0x180  EVENT_POP         R      0     Pops one entry: bit 31 ``VALID``, bits 7:0 ``MERGED``
0x184  EVENT_STAMP_LO    R      0     Stamp of the last popped entry, bits 31:0
0x188  EVENT_STAMP_HI    R      0     Stamp of the last popped entry, bits 63:32
0x18C  EVENT_LEVEL       R      0     Entries in the FIFO (0 to 8)
0x190  EVENT_CONTROL     RW     0     Bits 3:0 ``THRESHOLD``, bit 8 ``FLUSH`` (write 1, reads 0)
0x194  EVENT_MERGED      R      0     Merged events since reset
0x198  EVENT_DROPPED     R      0     Dropped entries since reset
====== ================= ====== ===== ======================================================================

The event FIFO holds 8 entries. A read of ``EVENT_POP`` removes the oldest entry and loads its stamp
into ``EVENT_STAMP_LO`` and ``EVENT_STAMP_HI``. A pop of an empty FIFO returns 0 (``VALID`` clear),
leaves the stamp registers unchanged, and changes nothing else. ``FLUSH`` empties the FIFO in the
access cycle. An entry that arrives in the cycle of a flush is kept, unless the FIFO was full at the
start of that cycle, in which case it is dropped and counted like any other. Whether the FIFO is
full is judged on its level at the start of the cycle, so a pop in the cycle an entry arrives does
not make room for it. ``EVENT_LEVEL`` and the ``EVENT_LEVEL`` interrupt use the same level.

1PPS
====

The PPS target is a cycle time with 16 fraction bits (``T``, in units of 2^-16 cycle). An edge is
driven on the first cycle ``c`` at or after the target, ``c = ceil(T / 2^16)``, and ``o_pps`` is
high from cycle ``c`` for ``PPS_WIDTH`` cycles. The residual ``c * 2^16 - T`` (0 to 65535, in 2^-16
cycle) and ``c`` read in ``PPS_RESIDUAL`` and ``PPS_EDGE`` from cycle ``c``, and so does
``INT_STATUS.PPS``. The period ``P`` and the offset are 48-bit values in 2^-16 cycle units, unsigned for the
period and two's complement for the offset.

The schedule keeps the scheduled target ``T`` (``PPS_NEXT``), the interval ``I`` between the previous
target and ``T``, the committed period ``P`` and the pending offset ``O`` (``PPS_OFFSET``). For an
edge in cycle ``c``, the next target ``T + P + O`` is computed at the end of cycle ``c - 1`` from ``P``
and ``O`` as they stand after any commit that completes in cycle ``c - 1``. Then ``I`` becomes
``P + O`` and ``O`` becomes 0, and ``PPS_NEXT`` shows the new target from cycle ``c``.
``PPS_STATUS.SCHEDULED`` is set while PPS is enabled and the edge cycle of ``T`` has been computed.
It reads 0 in the cycle after every change of ``T`` (an edge, an enable or an applied commit).

Writing ``PPS_CONTROL.ENABLE`` 1 while it reads 0 schedules the first target at ``PPS_START * 2^16``
with ``I = P`` and ``O = 0``. It is refused unless ``PPS_START`` is greater than ``w + G``, where
``w`` is the access cycle and G is ``PPS_GUARD``, and unless ``P >= (PPS_WIDTH + G) * 2^16``.
If a pulse from before an earlier disable is still high, the write is also refused unless
``PPS_START`` is greater than ``w + G + n + 1``, where ``n`` is the number of cycles the pulse
stays high after ``w``. A commit that applies at once is refused in that case too unless the edge
cycle of ``T + D`` is greater than ``w + G + n + 1``, with ``w`` the cycle in which the commit
completes. Every reported edge is therefore a rising edge on ``o_pps``. Writing 0 stops the schedule. A pulse in progress runs to its full width. ``PPS_WIDTH`` and
``PPS_GUARD`` can be written only while ``ENABLE`` reads 0. Otherwise the write is refused. A write
of ``PPS_WIDTH`` of 0 or of ``PPS_GUARD`` below 16 is refused.

Period and offset changes
-------------------------

A write of ``PPS_PERIOD_LO`` or ``PPS_OFFSET_LO`` goes to a shadow register. A write of
``PPS_PERIOD_HI`` or ``PPS_OFFSET_HI`` commits the high word together with the shadowed low word.
The commit takes two wait states, and ``w`` below is the cycle in which the write completes. Reads
return the committed period and the pending offset, not the shadows.

A commit has a change ``D``. For a period ``P'``, ``D = P' - P``. For an offset ``O'``, ``D = O'``.
Let ``H = (w + G) * 2^16``. The commit applies to the scheduled edge when PPS is enabled, ``T > H``
and ``T + D > H``. Then ``T`` becomes ``T + D`` and ``I`` becomes ``I + D``. Otherwise the scheduled
edge is kept and the change applies from the following one, with ``T`` and ``I`` unchanged. In both
cases a period commit sets ``P = P'``. A deferred offset commit adds ``O'`` to ``O``, and an applied
offset commit leaves ``O`` unchanged.

A commit is refused, and nothing changes, when after it ``I`` (PPS enabled only), ``P + O`` or ``P``
would be less than ``(PPS_WIDTH + G) * 2^16``. The last test matters when a positive offset is still
pending, because the offset is spent at the next edge and the period alone sets the interval after it. An offset commit while PPS is disabled is also refused,
and so is a deferred offset commit that would take ``O`` outside the 48-bit two's complement range.
To move the PPS by more than about one period less the width and the guard, you must spread the
change over several seconds.

Example: with ``P`` = 81,840,000 * 2^16, a width of 8,184,000 and G = 81,840, an offset of
-0.9 s (-73,656,000 * 2^16) would leave an interval of 8,184,000 cycles, which is less than
8,265,840, so the commit is refused.

Channel commands and status
===========================

You send a command to a channel by writing its arguments into the staging registers and then writing
``CMD_ISSUE``. The staging registers are shared by all channels and keep their values, so you only
rewrite what changes between commands.

====== ================== ====== =========== ===============================================================
Offset Name               Access Reset       Description
====== ================== ====== =========== ===============================================================
0x200  CMD_SEED           RW     0           Bits 9:0 G2 seed (``mrl_pkg::g2_seed`` of the PRN)
0x204  CMD_START_LO       RW     0           Start sample index, bits 31:0
0x208  CMD_START_HI       RW     0           Start sample index, bits 63:32
0x20C  CMD_CODE_PHASE     RW     0           Code NCO fraction at the start sample
0x210  CMD_CODE_STEP      RW     0x10000000  Code NCO step
0x214  CMD_CARRIER_STEP   RW     0           Carrier NCO step, signed
0x218  CMD_CARRIER_PHASE  RW     0           Carrier phase fraction at the start sample
0x21C  CMD_CONFIG         RW     0           Bits 1:0 ``MODE``, 5:4 ``SPACING``, 9:8 ``PROFILE``
0x220  CMD_ISSUE          W      0           Bits 3:0 ``CHANNEL``, bits 10:8 ``OP``
0x224  CH_BUSY            R      0           Bit ``c``: command slot of channel ``c`` occupied
0x228  CH_LATE_START      RW1C   0           Bit ``c``: a start of channel ``c`` was late
0x22C  CH_LOCK_LOST       RW1C   0           Bit ``c``: channel ``c`` lost lock
0x240  CH_STATUS_0        R      0           Status of channel 0, channel ``c`` at ``0x240 + 4c``
====== ================== ====== =========== ===============================================================

``MODE`` uses 1 for acquire and 2 for track, ``SPACING`` 0 for 0.5 chip, 1 for 0.25 chip and 2 for
0.1 chip. ``OP`` is 1 IDLE, 2 START, 3 RATES, 4 PROFILE or 5 SPACING (``mrl_pkg::ch_cmd_op_e``).

A write of ``CMD_ISSUE`` that completes in cycle ``w`` sends one command built from the staging
registers as they read in cycle ``w``. The command applies at sample N(w), which is the first sample
accepted in cycle ``w - 1`` or later. The channel's ``CH_BUSY`` bit is set from cycle ``w + 1`` and
clears in the cycle after the baseband strobe of sample N(w), at which the command applies. A command other than IDLE, or an ``INIT_COMMIT``, that completes in that strobe cycle is refused
as busy, and one that completes in the next cycle is accepted. The write is refused when:

* ``OP`` is 0, 6 or 7,
* the channel's ``CH_BUSY`` bit is set in cycle ``w`` and ``OP`` is not IDLE,
* ``OP`` is START and the channel's ``CH_STATUS.MODE`` is not IDLE in cycle ``w``.
* ``OP`` is not IDLE and a handover is in progress on the channel (``HO_CH_STATUS.STATE`` not 0 in
  cycle ``w``).

IDLE is never refused. It replaces any command waiting in the slot and wins over any other command
for the channel in the same sample. A START whose start index is lower than the index of the sample
it applies at is a late start: the channel goes back to idle, its ``CH_LATE_START`` bit and
``INT_STATUS.LATE_START`` are set. Commands to different channels never affect each other, and the
order in which commands to different channels apply within one sample is free.

``CH_LATE_START`` and ``CH_LOCK_LOST`` bits are set by the channel and cleared by writing 1. A set in
the same cycle as the clear wins. A loss of lock also sets ``INT_STATUS.LOCK_LOST``.

``CH_STATUS_c`` fields:

===== ============== =====================================================================
Bits  Field          Description
===== ============== =====================================================================
1:0   MODE           0 idle, 1 acquire, 2 track. An armed channel (START applied, start
                     index not yet reached) already shows the mode of its START.
2     BIT_SYNCED     Bit sync reached
5:4   PROFILE        Active loop profile
7:6   SPACING        Active correlator spacing
8     CODE_LOCK      Code lock from the loop engine
9     CARRIER_LOCK   Carrier lock from the loop engine
10    BUSY           Command slot occupied (as ``CH_BUSY``)
27:16 TAG            Run tag. An armed channel already shows the tag of the new run.
===== ============== =====================================================================

Loop registers
==============

The loop region starts at 0x400. Its registers are listed in the loop register section that follows,
with offsets relative to 0x400, and occupy 0x400 to 0x6FF. An address in the region that the section
does not list is refused, the last word of each channel status window (0x51C + 0x20c) included, and
so is every address from 0x700 to 0x7FF. A ``CMD_ISSUE``
START with mode TRACK queues the staged ``CMD_CARRIER_STEP`` and ``CMD_CODE_STEP`` as the starting
rates for ``i_init`` of ``mrl_loop``, tagged with ``CH_STATUS.TAG + 1``, which is the tag the START
gives the run when it applies. You do not need ``INIT_COMMIT`` to start a track channel.
``INIT_COMMIT`` overrides the rates of a running track channel. It queues ``INIT_CARRIER_STEP`` and
``INIT_CODE_STEP`` with ``CH_STATUS.TAG`` as it reads in the access cycle, and it is refused while
the channel's bit in ``CH_BUSY`` is set, so the tag always belongs to the current run. Queued rates
are sent in the next cycle, or later if the handover unit sends its own starting rates in that
cycle, which take precedence. A write of ``INIT_COMMIT`` or a START while rates are still queued is
refused. ``BIT_FIFO_POP`` takes the one wait state of every read. The loss-of-lock pulse of
a channel sets its ``CH_LOCK_LOST`` bit and ``INT_STATUS.LOCK_LOST``. ``BIT_FIFO_INDEX`` and the
per-channel status words follow the 64-bit and read rules of the APB section. The lock flags get
hysteresis from ``LOSE_CONFIG``, whose thresholds apply while a flag is set.

After reset the loop registers hold the values of the Reset column of the loop register section.
The ``dump_ms`` field of each profile reads 1 in the shadow and in use, so a channel dumps every
millisecond until you commit profiles, and the lock detectors start with windows and thresholds
derived for that dump length.

Acquisition registers
=====================

The acquisition region starts at 0x800. Its registers are listed in the acquisition register section
that follows, with offsets relative to 0x800. An address in the region that the section does not list
is refused. A write of ``ACQ_CONTROL`` with ``start`` set while a search is running is refused.
``INT_STATUS.ACQ_DONE`` is set when ``mrl_acq`` pulses ``o_done``.

Handover region
===============

The handover region starts at 0xC00. Its registers are listed in the handover register section that
follows, with offsets relative to 0xC00, and occupy 0xC00 to 0xC7C. An address in the region that
the section does not list is refused, and so is every address from 0xC80 to 0xDFF. A write of
``HO_REQUEST`` with ``START`` set is refused when the handover unit reports a refusal in the access
cycle.

Error outcomes
==============

========================================================== =================================================
Case                                                       Outcome
========================================================== =================================================
Sample strobe less than 5 cycles after the previous one    Sample dropped, counted, ``SAMPLE_OVERRUN``
Access to an unmapped address or a sub-word write          PSLVERR, nothing changes
Write to a read-only register                              PSLVERR, nothing changes
Channel command to a busy slot (not IDLE)                  PSLVERR, nothing sent
START to a channel that is not idle                        PSLVERR, nothing sent
Start index already past when the START applies            Channel idle, ``CH_LATE_START``, ``LATE_START``
Epoch schedule armed on an index below N(w)                PSLVERR, schedule unchanged
Epoch closer than 32 samples, or measurement FIFO too full Epoch dropped whole, counted, ``EPOCH_DROPPED``
Event FIFO full                                            Entry dropped, counted, ``EVENT_OVERFLOW``
Data-bit FIFO full                                         Newest bit dropped, counted, ``BIT_OVERFLOW``
PPS commit crowding an edge, or width and guard too large  PSLVERR, nothing changes
Acquisition start while a search runs                      PSLVERR, nothing changes
Handover request that the handover unit refuses            PSLVERR, ``HO_STATUS.REFUSAL`` tells why
Pop of an empty FIFO                                       Word with its valid bit clear
========================================================== =================================================

Requests that meet
==================

Where two requests meet on one register or resource, the outcome is as follows.

* APB and hardware on a W1C bit (``INT_STATUS``, ``CH_LATE_START``, ``CH_LOCK_LOST``): the set wins.
* A measurement pop and a record write in the same cycle: both happen. The record's words become
  visible only after its last word.
* A flush and a record copy: the flush waits for the record's last word and discards the record.
* An event entry arriving in the cycle of an event flush: the entry is kept, unless the FIFO was full
  at the start of the cycle, in which case it is dropped.
* A write of ``BIT_FIFO_DROPPED`` in the cycle a data bit is dropped: the count restarts at 1.
* An event entry arriving at a full FIFO in the cycle of a pop: the entry is dropped.
* A firmware command and the handover unit on one channel: while a handover is in progress on the
  channel, firmware can send it only IDLE, which cancels the handover. A handover request for a
  channel that is not idle or has a busy slot is refused by the handover unit.
* A starting rate from ``INIT_COMMIT`` or a TRACK start and one from the handover unit in the same cycle: the
  handover unit's goes to ``mrl_loop`` first and the queued one follows in the next free cycle.
* ``EPOCH_CONTROL`` written in the cycle an epoch falls: the epoch is judged with the old schedule,
  and the write is judged against the register as it reads in that cycle.
* ``EPOCH_PERIOD`` written in the cycle a periodic epoch falls: that step uses the old period.
* ``PPS_CONTROL.ENABLE`` written 0 in cycle ``w``: an edge in cycle ``w + 1`` is still driven, and no
  edge follows it.
* A PPS commit and an edge in cycle ``c``: a commit that completes in cycle ``c - 1`` is deferred and
  enters the next target, which is computed at the end of that cycle. A commit that completes in
  cycle ``c`` is judged against the new target like any later commit, and it applies to that target
  at once when both ``T`` and ``T + D`` are greater than ``H``.
* Two channel commands to one channel in one sample: the second is refused because the slot is busy,
  unless it is IDLE, which replaces the first.
* A firmware command and a loop update to one channel: both are applied at their own samples. An
  update with a stale tag is dropped by the channel.
* A read of a loop channel status register (``LOOP_CH_STATUS(c)`` to ``LOOP_CH_CODE_STEP(c)``) and a
  dump of channel c in the loop engine: the read shows the channel as it stands in the setup cycle
  of the read. It includes every dump whose update left the engine in that cycle or earlier, and no
  dump that had not yet passed its commit cycle. The read never shows part of a dump.
* A write of an acquisition result entry and a read of the same entry in one cycle (result window
  or handover): the write comes first, and the read returns the new entry one cycle later. A
  handover request judged in that cycle sees the entry before the write.
* A snapshot cancel and the start sample of the armed capture in one frame: a cancel in the cycle
  of the start strobe, or before it, releases the capture and nothing is written. A cancel after
  that strobe finds the capture running and has no effect, so the capture runs to its end.

.. include:: interface/fe.rst

.. include:: interface/corr.rst

.. include:: interface/loop_regs.rst

.. include:: interface/loop.rst

.. include:: interface/acq_regs.rst

.. include:: interface/acq.rst

.. include:: interface/fft.rst

.. include:: interface/ffe_regs.rst

.. include:: interface/ffe.rst
