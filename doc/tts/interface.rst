====================================================
Time-transfer and servo core interface specification
====================================================

``mrl_tts`` keeps a time of day on the clock that it disciplines, measures that clock against a
reference clock with a digital dual-mixer time-difference (DDMTD) phase detector, stamps link and
pulse events, and steers the oscillator with a proportional-integral servo. It depends on no other
block of Murrelet-GNSS. It has its own APB4 slave with a 4 KiB register map, one interrupt and its
own file list (``rtl/mrl_tts.f``). This document gives what you see at the ports and in the
registers, and every rule of the arithmetic that a testbench needs to predict them.

The helper clock runs at f·N/(N+1), where f is the reference frequency and N = 2^k. It samples both
the local and the reference clock. Each sampled clock becomes a beat at f/(N+1), and the time
between the two beats' edges, counted in helper cycles, is their phase difference magnified N
times. At 125 MHz and N = 2^14 one helper cycle is 0.49 ps of phase. The helper clock comes from a
PLL outside the core.

Ports
=====

======================= ===== ===== =================================================================
Port                    Dir   Width Description
======================= ===== ===== =================================================================
``i_clk``               in    1     Core clock, the disciplined local clock, nominal 125 MHz
``i_rst_n``             in    1     Core reset, synchronous to ``i_clk``, active low
``i_clk_dmtd``          in    1     Helper clock, f·N/(N+1) of the reference
``i_dmtd_rst_n``        in    1     Helper reset, synchronous to ``i_clk_dmtd``, active low
``i_clk_ref``           in    1     Reference clock at the nominal frequency of ``i_clk``
``i_ref_rst_n``         in    1     Reference reset, synchronous to ``i_clk_ref``, active low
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
``i_tx_mark``           in    1     Transmit mark, one-cycle strobe on ``i_clk``
``i_rx_mark``           in    1     Receive mark, one-cycle strobe on ``i_clk_ref``
``i_pps_in``            in    1     Reference pulse, asynchronous, rising edge
``o_pps``               out   1     Disciplined one pulse per second
``o_pps_fine``          out   20    Residual of the latest PPS edge in 2^-16 ns
``o_tod_sec``           out   48    Time of day, seconds
``o_tod_ns``            out   30    Time of day, nanoseconds
``o_tod_valid``         out   1     Time of day has been set
``o_dco_word``          out   24    Oscillator control word, signed
``o_dco_valid``         out   1     Strobe, one cycle, when ``o_dco_word`` changes by an update
======================= ===== ===== =================================================================

Clocks and resets
=================

The core has three clock domains. Each reset is synchronous to its own clock and active low, and it
may be asserted and released at any time, alone or with the others.

=========== ================ ================= ======================================================
Domain      Clock            Reset             Contents
=========== ================ ================= ======================================================
core        ``i_clk``        ``i_rst_n``       time of day, PPS, timestamps, servo, registers, APB
helper      ``i_clk_dmtd``   ``i_dmtd_rst_n``  DDMTD samplers, deglitchers, edge tags, averaging
reference   ``i_clk_ref``    ``i_ref_rst_n``   the receive-mark toggle and its reset flag
=========== ================ ================= ======================================================

``i_clk`` and ``i_clk_ref`` are also sampled as data by the first flops of the helper domain. That
is the method, so those two paths are not timed. Their delays must be matched in layout, because a
difference between them appears as a constant phase offset (which ``SERVO_SETPOINT`` can absorb).
Every other crossing passes a two-flop synchronizer from ``rtl/common`` or the request and
acknowledge handshake, which holds its data stable, so a DDMTD result crosses whole or not at all.

Cycles of ``i_clk`` are numbered ``c``. "Cycle ``c``" is the time between two rising edges of
``i_clk``. A register written by an APB access that completes in cycle ``c`` holds its new value from
cycle ``c + 1``. An input is high in cycle ``c`` when it is sampled high at the edge that ends cycle
``c``. The core reset ends in cycle r0, the first cycle in which ``i_rst_n`` is high.

A reset of one domain alone has these effects.

========== ==========================================================================================
Reset      Effect
========== ==========================================================================================
core       Every core register, counter, FIFO, the servo and the time of day take their reset values.
           ``o_pready``, ``o_pps``, ``o_irq``, ``o_dco_valid`` and ``o_tod_valid`` are low while it is
           asserted, so no APB transfer completes. ``DMTD_CTRL.ENABLE`` resets to 0, which stops the
           helper domain within a few helper cycles. A DDMTD result in flight is dropped whole.
helper     The DDMTD samplers, deglitchers, counters and averages restart. The beats restart as at
           enable, so the first rising edge of each beat after the reset is counted. The core sees
           the lost flag (``DMTD_STATUS.LOST_REF`` and ``LOST_LOCAL``) while the reset lasts and
           until both beats have edges again, and no result is sent. A result in flight is dropped
           whole or delivered whole, never twice.
reference  Receive marks are ignored while the reset is asserted and for 10 reference cycles after it
           ends. The reset itself never makes a receive stamp, and a mark before it is stamped.
========== ==========================================================================================

After the core reset ends, the first APB access, the first mark and the first DDMTD result are
served normally. A receive or pulse mark in the first 4 cycles after the core reset ends is ignored,
because its synchronizers are refilling.

APB4 slave
==========

The slave follows the AMBA APB4 protocol with a 12-bit byte address. Accesses must be word aligned
(``i_paddr[1:0]`` is ignored) and every access must have a setup phase, in which the address and
direction are registered. ``i_pprot`` is ignored.

========================= =========== ==================================
Access                    Wait states ``o_pready`` high in access cycle
========================= =========== ==================================
Write                     0           1st
Read                      1           2nd
========================= =========== ==================================

A write takes effect at the end of its access cycle. A read takes its value, and makes its side
effect (a holding register copy or a FIFO pop), in its first access cycle, and shows the value on
``o_prdata`` in the second. ``o_prdata`` is 0 outside a completing read.

``o_pslverr`` is high in the completing cycle of a refused access, and a refused access changes
nothing, not even a read side effect. A refused read returns 0. An access is refused when:

* its address is not in the register tables below,
* it writes a register of access R,
* it writes with ``i_pstrb`` other than ``4'b1111``,
* it writes a value or a command that the register's description refuses.

Unused bits of a register read as zero and ignore writes. A write-only register (access W) reads as
zero without an error.

Wide values are read low word first. A read of the lowest word of a wide value returns it and copies
the rest of the value, taken in the same cycle, into holding registers, which the following words
read. Wide values that you write (a time, an offset, a firmware error) go into shadow registers and
take effect whole at one commit.

Register map
============

================ ================ =================================================================
Range            Region           Contents
================ ================ =================================================================
0x000 to 0x0FF   Global           identification, interrupts
0x100 to 0x1FF   Time of day      increment, rate, set, step, slew, PPS
0x200 to 0x2FF   Timestamps       FIFO, per-source delays, pulse correction
0x300 to 0x3FF   Servo            source, actuator, gains, limits, lock and holdover
0x400 to 0x4FF   DDMTD            configuration and latest results
================ ================ =================================================================

The C header ``include/mrl_tts_regs.h`` defines every offset below as ``MRL_TTS_<NAME>`` and every
field as ``MRL_TTS_<NAME>_<FIELD>_MASK`` and ``_SHIFT``.

Global registers
----------------

====== ============== ====== ============ ======================================================
Offset Name           Access Reset        Description
====== ============== ====== ============ ======================================================
0x000  ID             R      0x4D545453   Identification ("MTTS")
0x004  VERSION        R      0x00010000   Version 1.0
0x008  SCRATCH        RW     0            Free for software
0x010  INT_STATUS     RW1C   0            Interrupt status, one bit per source, write 1 to clear
0x014  INT_ENABLE     RW     0            Interrupt enable, bits 13:0
0x018  INT_PENDING    R      0            ``INT_STATUS & INT_ENABLE``
====== ============== ====== ============ ======================================================

An interrupt source sets its ``INT_STATUS`` bit in the cycle after its event. A set and a clear of
the same bit in one cycle leave it set. ``o_irq`` is high while ``INT_PENDING`` is not zero. The C
header names each bit ``MRL_TTS_INT_<SOURCE>_MASK`` and ``_SHIFT``, which serve all three registers.

=== ================= ===================================================================
Bit Source            Event
=== ================= ===================================================================
0   TS_READY          an entry was written and the FIFO level reached ``TS_CTRL.THRESHOLD``
1   TS_OVERFLOW       an entry was dropped because the FIFO was full
2   SERVO_STATE       the servo state changed
3   LOCK_GAINED       the servo entered LOCKED
4   LOCK_LOST         the servo left LOCKED
5   HOLD_ENTERED      the servo entered HOLDOVER
6   HOLD_LEFT         the servo left HOLDOVER
7   REF_LOST          the DDMTD lost flag rose (either beat)
8   HELPER_MISMATCH   the DDMTD helper-ratio mismatch flag rose
9   PULSE_MISSING     no pulse on ``i_pps_in`` within ``SERVO_PULSE_TIMEOUT``
10  PPS_OUT           an edge on ``o_pps``
11  PULSE_IN          a pulse on ``i_pps_in`` was stamped
12  SERVO_STEP        the servo stepped the time of day
13  SLEW_DONE         a slew used up its offset
=== ================= ===================================================================

Time of day
===========

The time of day T is a 48-bit second count, a 30-bit nanosecond count and a 32-bit fraction of a
nanosecond. T(c) is its value in cycle ``c``. Every cycle the addend A(c), in 2^-32 ns, is added and
the nanoseconds carry into the seconds at the second length S (``TOD_SECOND``, 10^9 by default):

* v = T(c).ns·2^32 + T(c).frac + A(c)
* if v ≥ S·2^32, then T(c+1).ns·2^32 + T(c+1).frac = v − S·2^32 and T(c+1).sec = T(c).sec + 1
  (a carry), else T(c+1) takes v and the same seconds.

The addend is a register. It resets to 0, so A(r0) = 0 and T(r0+1) = T(r0). It is loaded at the
end of every cycle from the values held in that cycle, so a register write that completes in cycle
``c`` first changes A(c+2):

* A(c+1) = I + R + Rs + s(c), where I = {``TOD_INCR_NS``, ``TOD_INCR_FRAC``}, R = ``TOD_RATE``
  (signed), Rs = the servo output when the servo runs with the rate actuator, else 0, and s(c) is
  the slew amount of cycle ``c`` below, all held in cycle ``c``.

The sum is taken in 38 bits. A negative sum, which only R and Rs near their negative limits can make,
gives A(c+1) = 0, so time never runs backward.

Set, step and slew
------------------

A set or a step is written into the shadow (``TOD_SHADOW_NS``, ``TOD_SHADOW_SEC_LO``,
``TOD_SHADOW_SEC_HI``, ``TOD_SHADOW_FRAC``) and committed by a write of ``TOD_COMMIT``. A commit that
completes in cycle ``c`` acts on T(c+2):

* set: T(c+2) = the shadow, with the fraction in bits 31:16 and bits 15:0 zero. ``o_tod_valid`` is
  high from cycle ``c + 2`` until the next core reset.
* step: T(c+2) = T(c+1) + A(c+1) + D, where D is the shadow read as a signed offset: seconds as a
  48-bit two's complement number, plus nanoseconds and fraction as non-negative parts. The
  nanoseconds are normalized into [0, S) with a carry or borrow of one second.

The normalization of a step relies on T(c+1).ns < S. That holds at all times unless ``TOD_SECOND``
is written below T.ns, after which the nanoseconds carry once per cycle by the rule above until they
are below S.

A step from the servo carries a signed offset D in 2^-16 ns with ``|D|`` < S·2^16. If the servo strobes
a step in cycle ``c``, T(c+2) = T(c+1) + A(c+1) + D, normalized the same way. A commit and a servo
step that meet on one cycle are both applied, the servo step first.

A slew is written as a signed 48-bit offset in 2^-16 ns (``TOD_SLEW_LO``, ``TOD_SLEW_HI``) and a rate
(``TOD_SLEW_RATE``, the largest amount added per cycle, in 2^-32 ns), and started by a write of
``TOD_SLEW_COMMIT.START``. A start that completes in cycle ``c`` sets the remaining offset Q to the
offset times 2^16 in cycle ``c + 1``. In every cycle ``d`` with Q ≠ 0 the slew amount is
s(d) = sign(Q)·min(``|Q|``, rate) and Q(d+1) = Q(d) − s(d). In other cycles s(d) = 0. When Q reaches 0
the slew is done, ``TOD_STATUS.SLEW_BUSY`` falls and ``SLEW_DONE`` is raised. The event is the cycle
that adds the last amount, so the ``INT_STATUS`` bit is set in the first cycle in which
``SLEW_BUSY`` reads 0. A start with offset 0 leaves Q at 0 and raises ``SLEW_DONE`` from the start
cycle. ``CANCEL`` sets Q to 0 and raises nothing. "A slew runs" means Q ≠ 0. Time never runs
backward during a slew.

PPS output
----------

``o_pps`` rises in the first cycle at or after each second boundary: in cycle ``c`` when T(c) came
from T(c−1) through a carry of the addition above, ``PPS_CTRL.ENABLE`` was 1 in cycle ``c − 1`` and
``o_pps`` was low in cycle ``c − 1``. It then stays high for exactly ``PPS_WIDTH`` cycles, taking
the width held in cycle ``c − 1``, whatever a set, step, slew, width write or an enable change does
in the meantime. These rules cover the special cases:

* A set or a step never makes an edge, even when it moves T across a second boundary. The next edge
  comes at the next carry.
* A carry in the commit cycle of a step (T(c+2) in the formula above) makes no edge.
* A carry while ``o_pps`` is still high makes no edge. ``PPS_SKIPPED`` counts it when ``ENABLE`` was
  1 and the carry is not in the commit cycle of a set or step, that is when it would otherwise
  have made an edge.
* A slew changes A, so a carry that a slew advances or delays makes its edge as usual.

The residual of an edge in cycle ``c`` is how far past the boundary T(c) is: bits 3:0 of T(c).ns and
bits 31:16 of T(c).frac, 20 bits in 2^-16 ns, saturated to 2^20 − 1 when T(c).ns ≥ 16. It appears on
``o_pps_fine`` and in ``PPS_RESIDUAL`` from cycle ``c`` and holds until the next edge. Every edge
raises ``PPS_OUT`` and counts in ``PPS_COUNT``. ``PPS_COUNT`` and ``PPS_SKIPPED`` include an edge or a
skipped carry from the cycle after it.

``o_tod_sec`` and ``o_tod_ns`` carry T(c).sec and T(c).ns in cycle ``c``.

Time of day registers
---------------------

====== ================== ====== ============= ======================================================
Offset Name               Access Reset         Description
====== ================== ====== ============= ======================================================
0x100  TOD_INCR_NS        RW     8             Bits 3:0 ``NS``, whole nanoseconds of I. 0 is refused
0x104  TOD_INCR_FRAC      RW     0             Fraction of I in 2^-32 ns
0x108  TOD_RATE           RW     0             Signed rate adjust R in 2^-32 ns per cycle
0x10C  TOD_SECOND         RW     1000000000    Bits 29:0, second length S in ns. Values below 1000 or
                                               above 1000000000, and a write in a cycle in which the
                                               servo strobes a step, are refused
0x110  TOD_NS             R      0             Bits 29:0 T.ns. The read copies T.sec and T.frac
0x114  TOD_SEC_LO         R      0             Bits 31:0 of T.sec, held
0x118  TOD_SEC_HI         R      0             Bits 15:0: bits 47:32 of T.sec, held
0x11C  TOD_FRAC           R      0             T.frac, held
0x120  TOD_SHADOW_NS      RW     0             Bits 29:0, shadow nanoseconds
0x124  TOD_SHADOW_SEC_LO  RW     0             Shadow seconds, bits 31:0
0x128  TOD_SHADOW_SEC_HI  RW     0             Bits 15:0, shadow seconds, bits 47:32
0x12C  TOD_SHADOW_FRAC    RW     0             Bits 15:0, shadow fraction in 2^-16 ns
0x130  TOD_COMMIT         W      0             Bit 0 ``SET``, bit 1 ``STEP``. A write with both or
                                               neither bit set, with the shadow nanoseconds not below
                                               S, or while a slew runs is refused
0x134  TOD_SLEW_LO        RW     0             Slew offset in 2^-16 ns, bits 31:0
0x138  TOD_SLEW_HI        RW     0             Bits 15:0, slew offset bits 47:32 (signed)
0x13C  TOD_SLEW_RATE      RW     0             Slew rate in 2^-32 ns per cycle
0x140  TOD_SLEW_COMMIT    W      0             Bit 0 ``START``, bit 1 ``CANCEL``. A start while a slew
                                               runs, with rate 0, or with a rate above half of I, or a
                                               write with both bits set is refused
0x144  TOD_STATUS         R      0             Bit 0 ``VALID``, bit 1 ``SLEW_BUSY``, bit 2 ``PPS``
                                               (level of ``o_pps``)
0x148  TOD_SLEW_REMAIN    R      0             Remaining offset Q in 2^-16 ns (Q shifted right by 16),
                                               saturated to signed 32 bits
0x150  PPS_CTRL           RW     0             Bit 0 ``ENABLE``
0x154  PPS_WIDTH          RW     12500000      Pulse width in cycles. 0 is refused
0x158  PPS_RESIDUAL       R      0             Bits 19:0, residual of the latest edge. The read copies
                                               the edge's seconds
0x15C  PPS_SEC_LO         R      0             Seconds of the latest edge, bits 31:0, held
0x160  PPS_SEC_HI         R      0             Bits 15:0, seconds of the latest edge, bits 47:32, held
0x164  PPS_COUNT          R      0             Edges since reset, wraps
0x168  PPS_SKIPPED        R      0             Bits 15:0, carries that made no edge because ``o_pps``
                                               was high, saturates
====== ================== ====== ============= ======================================================

DDMTD phase detector
====================

The DDMTD is configured in the core domain by ``DMTD_CTRL``. Its fields must not change while it is
enabled, so a write that changes ``K``, ``M`` or ``GLITCH`` while ``ENABLE`` is 1 (before or after
the write) is refused, as is ``K`` outside 10 to 16, ``M`` above 8 or ``GLITCH`` of 0.

Each enable starts a new run, which the core and the helper domain agree on through a four-phase
handshake of two synchronized levels. The core requests a run while ``ENABLE`` is 1, but raises the
request only after it has seen the helper domain stopped. The helper domain copies ``K``, ``M`` and
``GLITCH`` into its own registers while it is stopped, and it starts running when it sees the request
and no result is open in the crossing. It stops as soon as it sees the request low. The run has
started, for the core, when the core sees the helper domain running while its request is up and
``ENABLE`` is 1. While stopped, the helper domain holds its counters and sends nothing, and the core
takes no result until the run has started, so a result in flight when ``ENABLE`` falls (by a write or
by the core reset) is dropped whole, even when ``ENABLE`` rises again before the helper domain has
seen it fall. In that case the new run starts once the helper domain has stopped.

A request that is withdrawn soon after it was raised can still start a short run in the helper
domain, and the running level of that run reaches the core a few cycles after the withdrawal. To
avoid taking that level as the start of the next run, the core trusts a stopped helper domain only
from 16 core cycles after a disable has withdrawn its request, or after the core reset has ended.
When you enable the DDMTD within that time, the run starts up to 16 cycles later than it otherwise
would.

Sampling and edges
------------------

Each of ``i_clk`` and ``i_clk_ref`` passes two synchronizing flops on the helper clock, which gives
the local beat and the reference beat. A free-running 24-bit helper count h increments every helper
cycle while enabled. A deglitcher on each beat declares a rising edge when the beat has been sampled
high in G = ``GLITCH`` consecutive helper cycles after it was last declared low, and declares it low
after G consecutive low samples. It starts declared high at enable, so a beat that is high then makes
no edge. The edge's tag is h of the first of the G high samples. The same deglitcher on both beats
makes its delay common, so it cancels in the difference.

Phase
-----

At each reference edge, with tag t_r, the latest local edge tag t_l (declared in the same helper
cycle or earlier) gives the wrapped phase in helper cycles,

* φ_h = ((t_r − t_l + N/2) mod N) − N/2, in [−N/2, N/2),

which pairs the reference edge with the nearest local edge when the clocks are syntonized. A
positive phase means that the reference edge comes after the local edge, by φ_h·T/N, where T is the
clock period. Phases leave the unit in 2^-16 cycle, φ = φ_h·2^(16−k).

The phase is also unwrapped beat by beat. The change Δ_n = ((φ_h,n − φ_h,n−1 + N/2) mod N) − N/2 is
added, scaled to 2^-16 cycle, to a 48-bit running phase U in 2^-16 cycle, U_n = U_n−1 + Δ_n·2^(16−k)
(modulo 2^48), which starts at U = φ with Δ = 0 on the first result after the DDMTD is enabled or
recovers from a lost beat. Averaging and the servo see U, so they never see the wrap. The pull-in
range is about 1/(4N) of the clock frequency (240 ppm at N = 2^10, 15 ppm at N = 2^14), where Δ
stays within ±N/4.

The average over M = 2^m results is the 56-bit sum of M consecutive values of U shifted right by m
(arithmetic) and cut to 48 bits, in 2^-16 cycle. Averaging windows are counted from the first result
after enable or recovery, so every window holds M results of one unbroken run.

Beat periods and faults
-----------------------

The unit measures both beats' periods, the difference of successive tags of each beat, saturated to
18 bits. A period is measured only between two edges of a beat with no loss between them, and it
reads 0 until then (after enable, and from a loss of that beat). The reference beat's period is N
exactly when the helper clock is right, so a measured reference period more than N/16 away from N
sets the helper-ratio mismatch flag, and a period within N/16 clears it. The local beat's period is
N/(1 + ε(N+1)) for a local frequency offset ε, so it is only checked against the pull-in range:
outside N − N/4 to N + N/2 it sets ``LOCAL_RANGE``, which is status only, and within it clears it.
Both flags read 0 from the cycle in which ``ENABLE`` is 0 until the next run has started.

A beat with no rising edge for 2N helper cycles (since its last edge, or since enable) is lost. While
either beat is lost no result is sent and the lost flag is high. Only a rising edge that ends a
silence of 2N helper cycles after a counted edge is ignored, because a clock that stopped low and
starts again makes a rising step anywhere in the beat. The flag falls when both beats have had a
counted edge again, so a stopped clock is back within two beats of its restart. The lost flag reads 1
from the cycle in which ``ENABLE`` is 0 until the next run has started. Each rise of the flag while
``ENABLE`` is 1 counts in ``DMTD_LOST_COUNT`` and raises ``REF_LOST``, so a loss or a helper reset
during a run counts, and a disable, a core reset or the start of a run does not.

Results
-------

A result is sent for every reference edge that has a local edge in the current run. It crosses to
the core through the handshake and carries:

============== ===== ==========================================================================
Field          Width Content
============== ===== ==========================================================================
seq            8     result number, wraps, counted from 0 after the helper reset
phase          16    φ, signed, 2^-16 cycle
delta          18    Δ_n·2^(16−k), signed, 2^-16 cycle
average_valid  1     this result closes an averaging window
average        48    the average of U of the latest window that closed, signed, 2^-16 cycle (0
                     after the helper reset until a window closes)
ref_period     18    reference beat period in helper cycles
local_period   18    local beat period in helper cycles
mismatch       1     helper-ratio mismatch flag after this edge
local_range    1     local period out of range
============== ===== ==========================================================================

``ref_period`` and ``local_period`` take account of every edge declared up to 4 helper cycles after
the result's reference edge, and ``mismatch`` and ``local_range`` of every edge declared up to 3
helper cycles after it.

A result that is formed while the previous one still waits for the handshake replaces it, and its
``seq`` shows the gap. This happens only when reference edges come faster than the handshake, which
a beat with glitches that G does not cover can cause.

Results arrive at the beat rate f/(N+1), one every N + 1 cycles at most. The handshake takes a few
cycles of each clock, so results never queue. The lost and mismatch flags also reach the core as
levels through two-flop synchronizers, so the core sees them when no result arrives. The core shows
them only while the run has started.

DDMTD registers
---------------

====== ================== ====== ============ ======================================================
Offset Name               Access Reset        Description
====== ================== ====== ============ ======================================================
0x400  DMTD_CTRL          RW     0x0004_00A0  Bit 0 ``ENABLE``, bits 8:4 ``K`` (N = 2^K), bits 15:12
                                              ``M`` (average over 2^M results), bits 23:16 ``GLITCH``
0x404  DMTD_STATUS        R      0x3          Bit 0 ``LOST_REF``, bit 1 ``LOST_LOCAL``, bit 2
                                              ``MISMATCH``, bit 3 ``LOCAL_RANGE``, bits 15:8 ``SEQ`` of
                                              the latest result
0x408  DMTD_PHASE         R      0            Bits 15:0, φ of the latest result (signed)
0x40C  DMTD_DELTA         R      0            Δ of the latest result, sign-extended
0x410  DMTD_AVERAGE_LO    R      0            Latest average, bits 31:0. The read copies bits 47:32
0x414  DMTD_AVERAGE_HI    R      0            Bits 15:0: latest average, bits 47:32, held
0x418  DMTD_REF_PERIOD    R      0            Bits 17:0, reference beat period of the latest result
0x41C  DMTD_LOCAL_PERIOD  R      0            Bits 17:0, local beat period of the latest result
0x420  DMTD_LOST_COUNT    R      0            Bits 15:0, rises of the lost flag, saturates
====== ================== ====== ============ ======================================================

``DMTD_STATUS`` bits 3:0 are the synchronized levels while the run has started. Otherwise
``LOST_REF`` and ``LOST_LOCAL`` read 1 and ``MISMATCH`` and ``LOCAL_RANGE`` read 0, so bits 3:0 read
0x3 from the cycle in which ``ENABLE`` is 0, after a core reset, and until the run has started.

Timestamps
==========

Three sources are stamped: transmit marks, receive marks and pulses. Each stamp is a time of day
with a 16-bit fraction (2^-16 ns), and a per-source delay register (signed, 2^-16 ns) is added to
it. T(c) enters every stamp with its fraction cut to the upper 16 bits. Additions are normalized
into [0, S) with one carry or borrow of one second, so each delay, and ``PULSE_DELAY`` plus
``PULSE_CORR``, must stay below S − 16 ns in magnitude.

Each mark is detected in a cycle s, given below for each source. Its stamp takes the delay
registers as they are in cycle s + 1 and is written at the end of cycle s + 3 + w, where w (0 to 2)
is its wait for the FIFO given under FIFO and sequence numbers.

Transmit stamps
---------------

A transmit mark high in cycle ``c`` is stamped T(c) plus ``TX_DELAY``, with s = c. The stamp is exact,
and its fine flag is set.

Receive stamps
--------------

The true time of a receive mark is the rising edge of ``i_clk_ref`` at which ``i_rx_mark`` is
sampled high, expressed in local time: T(c) + (t − t_c)/T·A(c), where t_c is the rising edge of
``i_clk`` that starts cycle ``c``, the last local edge at or before the reference edge t. At that edge
a flop on ``i_clk_ref`` toggles. The core samples the toggle through two synchronizers, one whose
first flop is clocked by the rising edge of ``i_clk`` and one whose first flop is clocked by the
falling edge. The output of the rising-edge synchronizer changes in cycle x, two cycles after its
first flop takes the new level, and the output of the falling-edge synchronizer changes in cycle y,
which is x or x + 1. The mark is detected in s = y + 1.

Receive marks must be at least 4 reference cycles apart. A mark less than 4 reference cycles after
the last accepted mark is ignored.

The position of the reference edge inside the local cycle comes from the latest DDMTD single-beat
phase φ, extrapolated to the mark by the phase change per beat that the two beat periods give. The
result used is the latest one that reached the core at least 5 cycles before x, in cycle v, and

* d = ``ref_period`` − ``local_period``, the phase change per beat in helper cycles,
* D = (φ mod 1)·N, the low 16 bits of φ read unsigned and shifted right by 16 − k, the helper cycles
  by which the measurement, taken at the local beat edge, precedes the reference beat edge. When
  ``local_period`` > N and D + N < ``local_period``, the measurement may also be one local beat
  older, and D + N/2 is used instead,
* a = x − v + 6 + D, the age of the measurement at the mark in cycles,
* φ_e = φ + (d·a) >> (2k − 16) (arithmetic, 2^-16 cycle),

and p = φ_e mod 1 (its low 16 bits, unsigned) is the reference edge's position after the local edge.
When p is in [1/4, 3/4) the rising-edge synchronizer saw the toggle without ambiguity and c = x − 2.
Otherwise the falling-edge one did, and c = y − 2 for p < 1/4 and c = y − 3 for p ≥ 3/4. The stamp
is T(c) + (p·A(c) >> 32) + ``RX_DELAY``, and its fine flag is set. It is within 1 ns of the true time
when the delays of ``i_clk`` and ``i_clk_ref`` to the DDMTD samplers and to the synchronizers are
matched.

The fine flag is clear, and the stamp is T(c') + ``RX_DELAY`` with c' = x − 2, the cycle before the
rising-edge synchronizer's first flop changed (within one cycle of the true time), when any of these
holds:

* fewer than two results reached the core since the DDMTD was last disabled or lost, both counted up
  to cycle x − 5 (the first result of a run has no beat periods),
* x − v ≥ 2^(k+1),
* ``|d|`` > N/16,
* ``|(d·a) >> (2k − 16)|`` > 2^13 (an extrapolation of more than 1/8 cycle),
* y is neither x nor x + 1.

Pulse stamps
------------

``i_pps_in`` is sampled by two synchronizers, one on each edge of ``i_clk``. A pulse is a first high
sample that follows at least four low samples (two cycles low). The first sampling edge that sees it
high and the one before it bound the arrival to half a cycle. The stamp is the centre of that
interval: T(c) − (A(c) >> 18) when the rising edge that starts cycle ``c`` is the first to see it,
T(c) + (A(c) >> 18) when the falling edge inside cycle ``c`` is, with s = c + 2. Its error is at most
a quarter cycle, plus the truncations to 2^-16 ns. A pulse must stay high for more than half a
cycle to be seen for certain. ``PULSE_DELAY`` and the pending ``PULSE_CORR`` are added.
``PULSE_CORR`` applies to the next pulse only and is cleared to 0 at the end of cycle c + 3, unless a
write of ``PULSE_CORR`` completes in that cycle, which is then kept for the following pulse.

Every pulse is stamped, goes to the servo and raises ``PULSE_IN``, whether or not ``TS_CTRL.PULSE``
is set, which only decides the FIFO entry. Pulse stamps have their fine flag set.

After the core reset ends in cycle r0, a receive mark with x − 2 < r0 + 4 and a pulse whose first
high sample is in a cycle before r0 + 4 are ignored.

FIFO and sequence numbers
-------------------------

Every stamp of a source enabled in ``TS_CTRL`` (as it is in cycle s + 2) is written into a 16-entry
FIFO. The FIFO takes one stamp per cycle, in the order of the cycles s and, for stamps of one cycle
s, in the order transmit, receive, pulse. A stamp whose turn has not come in cycle s + 3 waits in a
register of its source, and w is the number of stamps written ahead of it after cycle s + 2. A write
sees the level of the start of its cycle, so a pop in the same cycle does not make room for it. Each
source numbers its stamps from 0 after reset, 8 bits, wrapping, including those dropped. A disabled
source makes no entry and does not advance its number.

A stamp is dropped when an earlier stamp of its source still waits at the end of cycle s + 2, that
is, when that stamp is written after cycle s + 3. No stamp is dropped this way while the stamps of
each source are at least 3 cycles apart, or while only one source is stamped. A pulse stamp dropped this way does not reach the servo and does not
raise ``PULSE_IN``. Every other pulse stamp reaches the servo in the cycle after its write, or after
the cycle in which it would be written when ``TS_CTRL.PULSE`` is clear.

A full FIFO drops the new entry. Either drop counts the entry in that source's ``TS_LOST`` field (8
bits, saturating), sets the sticky ``TS_STATUS.OVERFLOW`` and raises ``TS_OVERFLOW``. Writing 1 to
``OVERFLOW`` clears the flag and every loss count. The drops in the cycle of that write are kept, so
the flag stays set and the count of each dropping source is its number of drops in that cycle (a
stamp dropped by the full FIFO and a later stamp of its source dropped behind a waiting one can fall
in one cycle). ``TS_READY`` is raised for every cycle that writes an entry and leaves the level at
``TS_CTRL.THRESHOLD`` or above. The event of both interrupts is the cycle after the write or the drop
(cycle s + 3 for a stamp dropped behind a waiting one), in which ``TS_STATUS.LEVEL`` shows the new
level.

A read of ``TS_POP`` pops the oldest entry whole into holding registers and returns its first word.
``TS_NS``, ``TS_SEC_LO`` and ``TS_SEC_HI`` then read the rest of that entry. A pop of an empty FIFO
returns 0 in every word (``VALID`` clear) and is not refused.

Timestamp registers
-------------------

====== ============== ====== ============ ==========================================================
Offset Name           Access Reset        Description
====== ============== ====== ============ ==========================================================
0x200  TS_CTRL        RW     0x0000_0100  Bit 0 ``TX``, bit 1 ``RX``, bit 2 ``PULSE`` enables, bits
                                          12:8 ``THRESHOLD`` (1 to 16, others refused)
0x204  TS_STATUS      RW1C   0            Bits 4:0 ``LEVEL`` (read only), bit 8 ``OVERFLOW`` (sticky,
                                          write 1 to clear)
0x208  TS_POP         R      0            Pop. Bit 31 ``VALID``, bit 30 ``FINE``, bits 29:28
                                          ``SOURCE`` (0 transmit, 1 receive, 2 pulse), bits 23:16
                                          ``SEQ``, bits 15:0 ``FRAC``
0x20C  TS_NS          R      0            Bits 29:0, nanoseconds of the popped entry
0x210  TS_SEC_LO      R      0            Seconds of the popped entry, bits 31:0
0x214  TS_SEC_HI      R      0            Bits 15:0, seconds of the popped entry, bits 47:32
0x218  TS_LOST        R      0            Bits 7:0 transmit, 15:8 receive, 23:16 pulse loss counts
0x21C  TX_DELAY       RW     0            Signed transmit delay, 2^-16 ns
0x220  RX_DELAY       RW     0            Signed receive delay, 2^-16 ns
0x224  PULSE_DELAY    RW     0            Signed pulse delay, 2^-16 ns
0x228  PULSE_CORR     RW     0            Signed correction of the next pulse, 2^-16 ns
====== ============== ====== ============ ==========================================================

Servo
=====

The servo runs one proportional-integral loop at a time. Its measurement source is the DDMTD
average against a setpoint, the pulse time error against the local second, or a time error that
firmware writes. Its actuator is ``o_dco_word`` or the time-of-day rate adjust. A positive error
means that the local clock is behind or slow and must speed up, and a positive output speeds it up.

Error
-----

=========== ===================== ==============================================================
Source      Update                Error e, signed 48 bits
=========== ===================== ==============================================================
DDMTD       each result with      e = G − U_avg in 2^-16 cycle, where U_avg is the result's
            ``average_valid``     average and G is the effective target below
pulse       each pulse stamp      x = ns·2^16 + frac of the stamp, minus S·2^16 when x ≥ S·2^15,
                                  and e = −x, in 2^-16 ns
firmware    each write of         e = {``SERVO_FW_ERROR_HI``, ``SERVO_FW_ERROR_LO``}, in 2^-16 ns
            ``SERVO_FW_ERROR_HI``
=========== ===================== ==============================================================

In DDMTD mode the first update after a start or a resume aligns the target: K = (U_avg −
``SERVO_SETPOINT`` + 2^15) >> 16 whole cycles, the goal is ``SERVO_SETPOINT`` + K·2^16, and G = U_avg,
so that update has e = 0. At every later update G first moves toward the goal by at most
``SERVO_SETPOINT_SLEW`` (0 moves it all the way), then e is formed. The goal follows later writes of
``SERVO_SETPOINT`` with the same K. The goal, G and e are taken modulo 2^48, and G moves in the
direction of goal − G read as a signed 48-bit number.

Filter
------

The filter uses the error saturated to 32 bits, e_s. The gains are 16-bit signed mantissas with
6-bit right shifts (arithmetic, rounding toward minus infinity). The integrator J holds 16 fraction
bits below the output unit.

* P = (K_p·e_s) >> s_p
* J' = J + (K_i·e_s) >> s_i, then limited so that \|J' >> 16\| ≤ ``SERVO_INT_LIMIT`` (J' is set to
  ±``SERVO_INT_LIMIT``·2^16 when it is beyond)
* y = P + (J' >> 16)
* if \|y\| ≤ ``SERVO_OUT_LIMIT`` the output is y and J takes J', else the output is ±``SERVO_OUT_LIMIT``
  and J keeps its value (anti-windup)

The output is 32 bits signed. In the DCO actuator mode ``o_dco_word`` is the output saturated to 24
bits, and ``o_dco_valid`` is high for one cycle when it is loaded. The output is loaded by an update
that runs the filter, on the entry into HOLDOVER, and in IDLE on the entry and on each write of
``SERVO_PRESET`` or ``SERVO_CTRL``. The write of ``RUN`` = 1 that starts the servo is such a write,
so it loads ``SERVO_PRESET`` onto ``o_dco_word`` with an ``o_dco_valid`` strobe when the actuator
that it selects is the DCO. In the rate actuator mode the output is the servo rate Rs in the
time-of-day addend in every state but IDLE, in 2^-32 ns per cycle, and ``o_dco_word`` holds its last
value. An update's output is loaded a fixed number of cycles after its measurement, stated in the
servo design document, and the servo takes the next update at any time after that. An update that
arrives earlier is dropped, and so is an update in flight when the state changes or when a fault of
the selected source or ``HOLD`` is present.

States
------

============ ==================================================================================
State        Behaviour
============ ==================================================================================
IDLE         ``SERVO_CTRL.RUN`` is 0. The output is ``SERVO_PRESET``, J = ``SERVO_PRESET``·2^16 and
             the holdover average H = ``SERVO_PRESET``·2^16. Updates are ignored.
TRACK        Updates run the filter. After L (``SERVO_COUNTS.LOCK``) consecutive updates with
             \|e\| ≤ ``SERVO_LOCK_THRESHOLD`` the state is LOCKED.
LOCKED       Updates run the filter, and H = H + ((y_out·2^16 − H) >> ``SERVO_COUNTS.AVERAGE``) after
             each that runs it. An update with \|e\| > ``SERVO_UNLOCK_THRESHOLD`` returns to TRACK.
HOLDOVER     The output is H >> 16 and J is frozen. A good update is one of the selected source while
             its fault is absent and ``SERVO_CTRL.HOLD`` is 0. After R (``SERVO_COUNTS.RESUME``)
             consecutive good updates the state is TRACK with J = H, and the DDMTD target is
             aligned again.
============ ==================================================================================

Writing ``RUN`` = 1 in IDLE enters TRACK with the lock count at 0. Writing ``RUN`` = 0 enters IDLE
from any state. A fault of the selected source, or ``HOLD`` = 1, moves TRACK or LOCKED to HOLDOVER.
The faults are:

=========== ================================================================================
Source      Fault
=========== ================================================================================
DDMTD       the lost or mismatch level from the DDMTD, or no result for ``SERVO_DMTD_TIMEOUT``
            cycles
pulse       no pulse stamp for ``SERVO_PULSE_TIMEOUT`` cycles since the last one or the start,
            which also raises ``PULSE_MISSING`` once per gap, with the first cycle of the
            fault as its event, in every state and whichever source is selected
firmware    no error write for ``SERVO_FW_TIMEOUT`` cycles since the last one or the start
=========== ================================================================================

A timeout fault is present in a cycle in which no event of its source arrives and the last event,
the start or the end of the core reset is at least the timeout's number of cycles earlier. The
events are every DDMTD result, with or without ``average_valid``, every pulse stamp and every
accepted write of ``SERVO_FW_ERROR_HI``, counted in the cycle after the write. An update therefore
clears its own source's timeout, and it is good when the source has no other fault. A fault present
in a cycle moves the state in the next.

Apart from ``PULSE_MISSING``, a fault of a source that is not selected is shown in ``SERVO_STATE``
and changes nothing else. Every state change raises ``SERVO_STATE``. Entering and leaving LOCKED
raise ``LOCK_GAINED`` and ``LOCK_LOST``, entering and leaving HOLDOVER raise ``HOLD_ENTERED`` and
``HOLD_LEFT``.

Step
----

In the pulse and firmware modes with ``SERVO_CTRL.STEP`` set, the first update with
\|e\| > ``SERVO_STEP_THRESHOLD`` steps the time of day by D = e (when \|e\| < S·2^16) instead of running
the filter, and raises ``SERVO_STEP``. No further step is made until the servo is started again. An
error too large to step sets ``SERVO_STATE.STEP_RANGE``, uses up the step and runs the filter. A start
clears ``STEP_USED`` and ``STEP_RANGE``. Updates in HOLDOVER never step.

The range is tested again in the cycle of the step strobe, against the S held in that cycle, because
``TOD_SECOND`` can be written while the update is in flight. A step that fails this test is
dropped. It sets ``STEP_RANGE`` in the next cycle, uses up the step, raises nothing and leaves the
output, J and H unchanged. A ``TOD_SECOND`` write that completes in the strobe cycle itself is not
seen by the test, so change ``TOD_SECOND`` only while no step can be made.

Servo registers
---------------

====== ====================== ====== ============ ====================================================
Offset Name                   Access Reset        Description
====== ====================== ====== ============ ====================================================
0x300  SERVO_CTRL             RW     0            Bits 1:0 ``SOURCE`` (0 DDMTD, 1 pulse, 2 firmware, 3
                                                  refused), bit 2 ``ACTUATOR`` (0 DCO, 1 rate), bit 4
                                                  ``RUN``, bit 5 ``HOLD``, bit 6 ``STEP``. A write that
                                                  changes ``SOURCE`` or ``ACTUATOR`` while the state is
                                                  not IDLE is refused
0x304  SERVO_STATE            R      0x100        Bits 1:0 state (0 IDLE, 1 TRACK, 2 LOCKED, 3
                                                  HOLDOVER), bit 8 ``DMTD_FAULT``, bit 9
                                                  ``PULSE_FAULT``, bit 10 ``FW_FAULT``, bit 11
                                                  ``STEP_RANGE``, bit 12 ``STEP_USED``
0x308  SERVO_KP               RW     0            Bits 15:0 mantissa (signed), bits 21:16 shift
0x30C  SERVO_KI               RW     0            Bits 15:0 mantissa (signed), bits 21:16 shift
0x310  SERVO_OUT_LIMIT        RW     0x007FFFFF   Bits 30:0, output limit
0x314  SERVO_INT_LIMIT        RW     0x007FFFFF   Bits 30:0, integrator limit in output units
0x318  SERVO_SETPOINT         RW     0            Signed DDMTD phase setpoint, 2^-16 cycle
0x31C  SERVO_SETPOINT_SLEW    RW     0            Largest target move per update, 2^-16 cycle
0x320  SERVO_STEP_THRESHOLD   RW     0xFFFFFFFF   Step threshold, 2^-16 ns
0x324  SERVO_LOCK_THRESHOLD   RW     0            Lock threshold on ``|e|``
0x328  SERVO_UNLOCK_THRESHOLD RW     0            Unlock threshold on ``|e|``
0x32C  SERVO_COUNTS           RW     0x0008_0808  Bits 7:0 ``LOCK`` L, bits 15:8 ``RESUME`` R (0 is
                                                  refused in either), bits 19:16 ``AVERAGE`` shift
0x330  SERVO_PRESET           RW     0            Signed output in IDLE and integrator start
0x334  SERVO_FW_ERROR_LO      RW     0            Firmware error, bits 31:0
0x338  SERVO_FW_ERROR_HI      RW     0            Bits 15:0, firmware error bits 47:32. The write
                                                  makes an update, refused unless ``SOURCE`` is
                                                  firmware and refused while an update is in
                                                  flight
0x33C  SERVO_FW_TIMEOUT       RW     125000000    Firmware update timeout, cycles
0x340  SERVO_PULSE_TIMEOUT    RW     137500000    Pulse timeout, cycles
0x344  SERVO_DMTD_TIMEOUT     RW     262144       DDMTD result timeout, cycles
0x348  SERVO_OUT              R      0            Output, signed
0x34C  SERVO_ERROR            R      0            Error of the latest update saturated to 32 bits
0x350  SERVO_AVERAGE          R      0            H >> 16, signed
0x354  SERVO_INTEG            R      0            J >> 16, signed
0x358  SERVO_UPDATES          R      0            Updates completed since reset, wraps. A step
                                                  and an update in HOLDOVER count. An update
                                                  dropped on arrival or in flight does not
====== ====================== ====== ============ ====================================================

Timing constraints
==================

``i_clk``, ``i_clk_dmtd`` and ``i_clk_ref`` are each timed at 125 MHz and are asynchronous to one
another. Every crossing starts at a flop and ends at the first flop of a synchronizer, or at a
handshake data register that is only loaded while its request is stable. The constraints bound each
crossing by one period of the receiving clock, ignoring clock latency, instead of declaring
asynchronous clock groups, because OpenSTA drops such bounds between clock groups. The inputs
``i_rx_mark`` and ``i_ref_rst_n`` on ``i_clk_ref``, ``i_dmtd_rst_n`` on ``i_clk_dmtd`` and every other
input except ``i_pps_in`` on ``i_clk`` have 30% of a period of input delay, and every output has 30%
of a period of output delay on ``i_clk``.

The paths that decide the receive and pulse stamps are held to windows instead. Each window is the
time from a launching edge to the data pin of a synchronizer's first flop, measured against that
flop's own clock edge, with the two edges aligned at their ports. It includes clock latency, setup
and hold. ``i_pps_in`` has an input delay of 0 on ``i_clk``, which only sets the origin of its
window.

=============== ============ =====================================================================
Path            Window       From, to and the figure that depends on it
=============== ============ =====================================================================
Receive toggle  0 to 1 ns    the toggle flop on ``i_clk_ref`` to the first flop of each receive
                             synchronizer, for receive stamps within 1 ns
Pulse input     0 to 0.4 ns  ``i_pps_in`` to the first flop of each pulse synchronizer, for pulse
                             stamps within a quarter cycle
=============== ============ =====================================================================

The receive merge tolerates almost a quarter cycle (2 ns) between the position p and the toggle as
the chosen synchronizer sees it. The error of p takes up to 1 ns, which the bound of fine receive
stamps covers, and the window gives the toggle the other 1 ns. A toggle outside its window can be
dated one cycle off or stamped coarsely.

A pulse stamp is the middle of the half cycle between two sampling edges, so its quarter-cycle
bound holds when both first flops see ``i_pps_in`` at the same offset from their own clock edge. A
difference between the two offsets adds half of itself to the error. The window leaves about
0.26 ns of difference at the slow corner, where the flops' setup and hold take 0.14 ns of it
(``make synth-tts``). The offset that the two flops share delays every pulse stamp, and you can take
it up in ``PULSE_DELAY``.

Before placement the clocks are ideal, so synthesis checks only the data part of each window. Only
the timing of a layout that reads these constraints checks the clock latencies. These delays must
also be matched in layout, and no constraint checks them:

* the delays of ``i_clk`` and ``i_clk_ref`` to the DDMTD's sampling flops, which the constraints
  leave untimed and on which every fine receive stamp depends,
* the offsets of ``i_pps_in`` at the two first flops of the pulse synchronizers, beyond the window,
  on which the quarter-cycle bound of pulse stamps depends.
