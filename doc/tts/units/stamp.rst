Timestamp unit
==============

``mrl_tts_stamp`` stamps transmit marks, receive marks and pulses with the time of day, adds the
per-source delays and keeps the stamps in a 16-entry FIFO in SRAM that you pop through the timestamp
registers. It also hands every pulse stamp to the servo. The registers and every rule of the
arithmetic are given in the interface specification (Timestamps). This section describes how the
unit is built and why.

Structure
---------

The unit reads the time of day of the current cycle on ``i_time`` and its addend on ``i_addend``, so
in cycle c they carry T(c) and A(c). It takes the DDMTD results, ``k``, the enable and the lost
level from ``mrl_tts_dmtd``, and the timestamp region of the register port from ``mrl_tts_csr``.

========================= =========================================================================
Module                    Contents
========================= =========================================================================
``mrl_tts_stamp``         register decode, refusals and read data, blanking after the core reset,
                          interrupt events, pulse stamp to the servo
``mrl_tts_stamp_ref``     reference domain: mark spacing, receive toggle, reset flag and its
                          sequence
``mrl_tts_stamp_rx``      the two toggle synchronizers, the flag synchronizer and the merge
``mrl_tts_stamp_phase``   latest DDMTD result, measurement age, extrapolation pipeline, fine
                          conditions
``mrl_tts_stamp_pulse``   pulse synchronizers on both edges and the pulse detector
``mrl_tts_stamp_math``    line of past times and addends, sub-cycle terms and delays of the three
                          sources
``mrl_tts_stamp_stage``   one waiting register per source, the order of the sources, numbering
``mrl_tts_stamp_sum``     addition of the offset and normalization to one second, shared by the
                          sources
``mrl_tts_stamp_fifo``    FIFO in ``mrl_ram_2p`` with a registered head, loss counts, overflow flag
                          and holding registers
``mrl_sync_fall``         synchronizer whose first flop is clocked on the falling edge
                          (``rtl/common``)
========================= =========================================================================

A mark is detected in cycle s, which is c for a transmit mark, c + 2 for a pulse and y + 1 for a
receive mark. From there all three sources run through pipelines of the same length up to the
adder, which takes one stamp per cycle. Stamps therefore reach the FIFO in the order of their
detection, and the staging keeps the order transmit, receive, pulse inside one cycle.

Receive crossing
----------------

A receive mark turns a toggle flop on ``i_clk_ref``. Two synchronizers bring the toggle into the core
domain. ``mrl_sync`` has two rising-edge stages. ``mrl_sync_fall`` samples on the falling edge and
then passes two rising-edge stages. Its first flop has only half a cycle to settle, which is why a
full-cycle stage follows it.

The first flop of both synchronizers has no reset, so the toggle reaches its data pin through wire
and buffers only. A reset term would put a gate there, which carries the reset path as well and
leaves the layout's hold repair no room to add delay on the toggle's path. The first flop keeps
sampling through the core reset, and only the later stages take the reset value. The pulse
synchronizers are built the same way.

If the reference edge lies a fraction p of cycle c after the local edge, the rising-edge output
changes in cycle c + 2 and the falling-edge output in c + 2 for p below 1/2 and c + 3 above. Near
p = 0 the rising-edge chain may take the change one cycle early or late, and near p = 1/2 the
falling-edge chain may. The rising-edge output therefore never changes later than the falling-edge
output, and at most one cycle earlier. The merge opens an event when the rising-edge output differs
from the level it tracks (cycle x), takes the position p of that cycle from the phase pipeline, and
closes when the falling-edge output has followed (cycle y, which is x or x + 1). With p in the middle
half it dates the mark by the rising-edge output, else by the falling-edge output, as the
specification gives. Each chain is used only where its sampling edge is at least a quarter cycle
away from the reference edge, so the choice tolerates an error of almost a quarter cycle in p. The
decision is registered, which takes the merge out of the cycle of the multiplier that follows.

A falling-edge output that changed before x, or has not changed by x + 1, can only come from a glitch
on a clock. The mark is then stamped coarsely by the rising-edge output.

Reset of the reference domain
-----------------------------

A toggle that the reset clears from 1 to 0 looks like a mark to the core. The toggle is therefore not
reset by ``i_ref_rst_n`` directly. It holds through the reset, and a sequence that starts when the
reset ends clears it under a flag that reaches the core first.

=========================== ================================================================
Cycle after the reset ends  Action in the reference domain
=========================== ================================================================
0                           the flag rises (visible from cycle 1)
3                           the toggle is cleared
6                           the flag falls
10                          marks are accepted again
=========================== ================================================================

A level that crosses into the core is seen between one and three core cycles after it changes, and
up to three and a half cycles by the falling-edge chain, depending on where its change meets the
sampling edges. Three reference cycles between the steps make sure that the core sees the flag
before the clear, sees the cleared toggle settled in both chains before the flag falls, and sees the
flag fall before the toggle of the next mark. While the core sees the flag, the merge follows the
rising-edge output instead of opening events.

The flag rises only after the reset ends, at least two reference cycles after the toggle of a mark in
the cycle before the reset. That mark opens its event before the flag reaches the merge, so it is
stamped. A reset during the sequence restarts it with the flag still high.

The toggle and the flag are set only by the sequence. In a gate-level simulation from X they stay
unknown until the first reset of the reference domain ends, and the core ignores the toggle until
the flag is seen low.

The later stages of the flag's synchronizer reset to 1. Those of the toggle synchronizers reset to
0 and refill with the toggle's level after the core reset. From cycle r0 + 1 the rising-edge output
shows the sample of cycle r0 − 1, which the first flop took while the reset was still asserted. The
merge follows the rising-edge output for the first six cycles after the core reset (x up to r0 + 5),
so neither that sample nor the refill opens an event, and this gives the specification's rule for
marks after the core reset. The pulse detector is blanked by the same counter.

Edge position
-------------

``mrl_tts_stamp_phase`` keeps the latest result and computes, every cycle, the position p and the
fine conditions for the cycle four cycles later. Stage A forms the age, stage B the two partial
products of d by the upper and lower nine bits of the age, stage C the product, and stage D the
shift by 2k − 16, the bound on the extrapolation and the sum with φ. This is why the rules of the
specification read the result and the DDMTD state of cycle x − 5. ``k`` is kept in a register, since
it only changes while the DDMTD is disabled.

The DDMTD phase of a result is the clock phase at the local beat edge that the result pairs with, and
that edge lies t_r − t_l helper cycles before the reference beat edge, which can be close to a whole
beat. The age is therefore counted from the local beat edge: the cycles since the result arrived,
plus D = (φ mod 1)·N for the distance between the two beat edges, plus a constant for the DDMTD's
delivery time. A constant that is wrong by one cycle costs at most 1/(16N) cycle at the steepest
slope that keeps the fine flag, which is 0.5 ps at N = 2^10.

When the local beat is longer than N, a small positive phase may belong to the local edge of the
same beat or of the beat before, which the result does not tell. The unit then takes the middle of
the two, so the error is at most half a beat of drift, \|d\|/(2N) cycles. Together with the rule that
\|d\| stays within N/16 this bounds the error to 1/32 cycle (250 ps at 125 MHz).

The slope is taken from the beat periods, d = ``ref_period`` − ``local_period``, instead of from Δ.
Δ is the change between two results, and each result is measured at its own local beat edge. When
the local beat is longer than N, some reference beats find no new local edge, the result repeats the
last one and Δ is 0. When it is shorter, some results skip a local edge and Δ is twice the slope.
Extrapolated over up to two beats, such a Δ would be wrong by up to two beats of drift, which is
0.5 ns at 2 ppm and N = 2^14. The periods are measured from edge to edge of each beat and stay right.

The first result of a run carries no beat periods, so the position is trusted from the second
result after the DDMTD was enabled or recovered.

Pulse sampler
-------------

``i_pps_in`` passes ``mrl_sync`` with a reset value of 1 and one more flop, and ``mrl_sync_fall``
with three stages and a reset value of 1. In cycle n + 2 the detector sees the rising-edge sample
taken at the start of cycle n and the falling-edge sample taken inside it, and keeps the samples of
the two cycles before. A first high sample after four low ones is a pulse. The reset values keep a
level that is high when the core reset ends from counting as a pulse.

The rising-edge sample taken at the start of cycle r0 was taken by the unreset first flop while the
reset was still asserted, and in cycles r0 + 4 and r0 + 5 the detector can count it as one of the
four low samples. Both cycles are blanked, so no pulse is found with the help of a sample taken in
reset.

Stamp arithmetic
----------------

``mrl_tts_stamp_math`` keeps the time of day of the last six cycles and the addend of the last four
in a line of registers, 712 flops in all, which runs through the core reset. Every source reads the
time of its mark's cycle from the line two cycles after detection, so no source carries a time of
day through its own pipeline. The receive mark sets the depth of the line, because its cycle lies up
to four cycles before its detection and the multiplier takes two stages.

=========== ============================ ================================== ==================================
Cycle       Transmit                     Receive                            Pulse
=========== ============================ ================================== ==================================
s           mark                         p times A(c), in two halves of     A(c) >> 18
                                         8 by 37 bits
s + 1       ``TX_DELAY``                 (p·A(c)) >> 32 plus ``RX_DELAY``   ± A(c) >> 18 plus ``PULSE_DELAY``
                                                                            and ``PULSE_CORR``, which is used
s + 2       staged, T(c) plus offset     staged, T(c) plus offset           staged, T(c) plus offset
s + 3       normalized, written          normalized, written                normalized, written
=========== ============================ ================================== ==================================

The table gives the cycles of a stamp that does not wait. A stamp that waits w cycles
enters the adder in s + 2 + w and is written in s + 3 + w. ``mrl_tts_stamp_sum`` adds the 34-bit offset to the nanoseconds and fraction of T(c) in a
48-bit sum. In the next cycle it forms the sum with one second added and with one second taken away
in parallel, and picks one by the sign of the sum and of the second difference. The seconds move by
one in the same way. A coarse receive stamp passes through the multiplier with p = 0.

Staging
-------

The FIFO takes one stamp per cycle, so ``mrl_tts_stamp_stage`` sits between the offsets and the
single adder. Each source has one register that holds its time of day, offset, fine flag, number
and enable. In cycle s + 2 the stage offers the adder the oldest stamp, taken from the registers
first, and among stamps of one cycle the first source. A stamp that is not taken waits in its
register, and its wait count says how old it is.

A stamp waits only behind stamps of other sources that are older or of the same cycle, and each
source offers at most one, so no stamp waits more than two cycles. A source whose register is still
held when its next stamp arrives drops the new one, which is counted like a drop of the full FIFO.
With the stamps of each source at least 3 cycles apart the register is always free again in time,
which is why the specification gives that spacing. Back-to-back transmit marks alone never wait.

Transmit and receive stamps of a disabled source skip the stage. Pulses always pass it, because the
servo takes every pulse stamp from the adder. Each source's number is taken when its stamp enters
the stage in cycle s + 2, so a stamp dropped behind a waiting one still takes its number and the
numbers stay in order. The enables are read from their register in that cycle, not from a write in
flight, because the write data comes from the APB inputs through the register port in the same
cycle and would otherwise reach the adder.

Sharing the adder saves two of the three copies of ``mrl_tts_stamp_sum``, which has 1,787 cells
in ``make synth-tts``. The register of each source holds about 140 bits.

FIFO
----

``mrl_tts_stamp_fifo`` keeps its 16 entries of 105 bits in ``mrl_ram_2p``, which builds the 1,680-bit
array from IHP SRAM macros, and holds the oldest entry in a head register. A write goes into the head
when the RAM is empty and no read is on its way, else into the RAM. When the head leaves on a pop, or
is empty while the RAM holds entries, the RAM is read, and the word loads the head in the next cycle.
The level counts the head, the word on its way and the stored entries. A write is accepted against
the level at the start of its cycle, so a pop in the same cycle never makes room for it.

The first word of ``TS_POP`` is read from the head in the cycle of the pop, and the same cycle copies
its seconds and nanoseconds into the holding registers, 78 bits. A pop of an empty FIFO clears them.
After a pop the head is loaded again at the end of the next cycle, so it cannot serve a pop in that
cycle. ``mrl_tts_csr`` gives every read a setup cycle and two access cycles, so pops are always at
least three cycles apart, and ``a_pop_spacing`` checks that no two pops are adjacent.

The RAM is never read at the address written in the same cycle, because the read address only
equals the write address when the RAM is empty, when nothing is read, or full, when nothing is
written. The macro's undefined result of such a read is therefore never used.

The module carries a reference queue for its checks, in which entries move down on a pop and every
write joins at the end, and a copy of the RAM. Both are only simulated and proved, never built.

Size and timing
---------------

``make synth-tts`` (IHP SG13G2, slow corner, 125 MHz) gives the unit these cells:

=========================== ======= ================
Module                      Cells   Area (um^2)
=========================== ======= ================
``mrl_tts_stamp`` with FIFO 2,707   45,540
``mrl_tts_stamp_math``      7,646   112,547
``mrl_tts_stamp_phase``     5,052   62,723
``mrl_tts_stamp_stage``     2,698   48,034
``mrl_tts_stamp_sum``       1,787   21,187
SRAM macros                 5       196,992
=========================== ======= ================

``mrl_ram_2p`` builds the FIFO from five ``RM_IHPSG13_2P_64x22_c2`` macros, of which only 16 of 64
words are used. No setup endpoint of the unit is below the 0.8 ns margin after buffering. The data
inputs of the macros need up to 0.51 ns more hold time than the flops that drive them give before
layout, which the hold repair of the layout must add.

Registers
---------

The region decodes bits 7:2 of the address. It answers in the cycle of the access with read data
formed from the registers, the head of the FIFO and the holding registers, and with the refusal of an
unknown address, of a write to a read-only register and of a threshold outside 1 to 16. The threshold
test is made a cycle ahead, in every cycle of the transfer, and registered, and
``a_value_judged_ahead`` checks that it equals the test of the written value in the completing
cycle. The refusal is formed from flops and gated with
the strobes last. The read data is not gated with it, because it is 0 at an unknown address, and
the APB slave takes read data only from an accepted read. Unused bits
read as 0. A write of ``PULSE_CORR`` wins over the clear by a pulse in the same cycle.

Verification
------------

The unit bench ``dv/tts_stamp`` runs each test in its own simulation with ``timeprecision`` 1 fs
(``make test-tts_stamp``). It drives the unit with a modelled time of day, a model of the DDMTD
written from the specification (samplers, deglitchers, tags, pairing, periods and delivery through a
delay), and clocks with a set frequency offset, start phase and 10 ps RMS edge jitter. Every stamp is
read back through the register port. Transmit and pulse stamps are compared bit for bit with the
specification's arithmetic. Receive stamps are compared bit for bit with the specification's
arithmetic worked out by the bench from the results that it delivered, and against the true time of
the reference edge, where a fine stamp must be within 1 ns. Pulse stamps must also be within a
quarter of the addend of the true arrival.

====================== ===================================================================
Test                   What it checks
====================== ===================================================================
``tx``                 transmit stamps with random delays, seconds of 1000 ns, steps of the
                       time of day and bursts of back-to-back marks
``pulse``              400 pulses at random phases and within 2 ps of each sampling edge,
                       random delays, the one-shot correction, the servo output
``rx_sweep``           N = 2^10, 20 ppm, a whole cycle of phase
``rx_2ppm_k10_rise``   N = 2^10, +2 ppm, through the rising sampling edge
``rx_2ppm_k10_fall``   N = 2^10, −2 ppm, through the falling sampling edge
``rx_2ppm_k14_rise``   N = 2^14, +2 ppm, through the rising sampling edge
``rx_2ppm_k14_fall``   N = 2^14, −2 ppm, through the falling sampling edge
``rx_2ppm_k14_slow``   N = 2^14, −2 ppm, through the rising sampling edge, where the
                       measurement age is ambiguous
``rx_addend``          the addend alternating between 8 and 11 ns and steps every 100 cycles,
                       so a stamp dated one cycle off or scaled by the wrong addend is wrong
``rx_rules``           coarse stamps with the DDMTD off, before its second result, with
                       results held back past 2N cycles and while lost, and marks closer
                       than 4 cycles
``rx_steep``           coarse stamps at 100 ppm and N = 2^10, where d exceeds N/16
``fifo``               order across sources with three stamps in one cycle, drops, loss
                       counts, the sticky flag and its clear, both interrupts, numbering
                       across drops and for a disabled source
``fifo_stage``         bursts of one to three transmit marks behind three stamps of one
                       cycle, where the third waits behind the second and is dropped, three
                       stamps of one cycle with room for 0 to 3 entries, and pops every
                       other cycle while three stamps of one cycle meet a FIFO with one
                       free entry, with at least one pop in a write cycle of a full FIFO
``regs``               reset values, read-back, unused bits, every refusal, the correction
                       used once
``reset_core``         12 core resets in traffic on all sources, marks in the first cycles
``reset_ref``          40 reference resets in receive traffic, with a mark in the cycle
                       before each and in the last ignored and first accepted cycles
====================== ===================================================================

The bench models no metastability, so the cases in which a synchronizer takes a change one cycle
early or late are reached only through the jitter of the clocks. The margins of the reference reset
sequence rest on the argument above, not on a simulation.

================================ ============ ============= =====================================
Receive test                     Worst error  RMS error     Fine stamps near the sampling edge
================================ ============ ============= =====================================
``rx_sweep``                     0.121 ns     0.033 ns      47 rising, 45 falling
``rx_2ppm_k10_rise``             0.083 ns     0.026 ns      308 rising
``rx_2ppm_k10_fall``             0.080 ns     0.027 ns      310 falling
``rx_2ppm_k14_rise``             0.084 ns     0.029 ns      277 rising
``rx_2ppm_k14_fall``             0.057 ns     0.020 ns      310 falling
``rx_2ppm_k14_slow``             0.174 ns     0.085 ns      358 rising
``rx_addend``                    0.025 ns     0.009 ns      43 rising, 42 falling
================================ ============ ============= =====================================

These figures are the error of fine stamps against the true time, measured by
``make test-tts_stamp`` at its default seed. A stamp counts as near a sampling edge within 1/16 cycle.
The larger error of ``rx_2ppm_k14_slow`` is the ambiguity of the measurement age described above.
The worst pulse stamp in ``pulse`` is 2.0152 ns from the true arrival, which is the quarter of that
cycle's addend (``make test-tts_stamp``).

Proof
-----

``formal/tts/stamp_fifo.sby`` proves by k-induction with SymbiYosys (depth 2, bitwuzla) that the FIFO
equals the reference queue in every reachable state: the head, the word read from the RAM and the
stored entries below the level in order, the level, the loss counts, the flag and the holding
registers. An entry is therefore popped whole, no entry is lost or repeated while the FIFO has room,
only the writes that find it full are dropped, and each drop sets the flag. It also proves that the
RAM is never read at the address written in the same cycle, that a pop of an empty FIFO clears the
holding registers, that they change only on a pop, and that the first word's valid bit follows the
level. The RAM in the proof is the flop model inside ``mrl_ram_2p``, which the wrapper builds when it
is not synthesized, and the proof ties its stored words to the copy that the FIFO keeps for its
checks. The harness ``formal/tts/mrl_tts_stamp_fifo_env.sv`` starts from reset and leaves every
input free, including the reset, except that pops are never in two cycles in a row, as from
``mrl_tts_csr``. ``formal/tts/stamp_fifo_reach.sby`` shows that a full FIFO, a write and a pop in
one cycle of a full FIFO, a pop of an empty FIFO and stored entries across the pointer wrap are
reachable (cover, depth 24).

The stage is not in the proof. Its order, its bound on the wait and its drops are checked in
simulation by its assertions and by the ``fifo`` and ``fifo_stage`` tests.

Assertions
----------

=============================== =====================================================================
Property                        Meaning
=============================== =====================================================================
``a_toggle_cause``              the toggle moves only for an accepted mark or for the clear under the
                                flag
``a_marks_after_flag``          no mark is accepted while the flag is high
``a_mark_gap``                  accepted marks are at least four cycles apart
``a_wait_one``                  an open event waits at most one cycle for the falling-edge output
``a_close_turns``               every close turns the tracked level
``a_quiet_blank``               no event opens while blanked or flagged
``a_fine_needs_results``        a fine position needs two results since the DDMTD was enabled or lost
``a_age_range``                 the age never overflows its width
``a_pulse_spacing``             pulses are never detected in adjacent cycles
``a_rx_product_range``          the receive sub-cycle term stays below one addend
``a_one_second``                one carry or borrow normalizes every stamp
``a_stamp_range``               the nanoseconds of a stamp are below the second length
``a_wait_bound``                a stamp waits at most two cycles in the stage
``a_work``                      the adder takes a stamp in every cycle that has one
``a_model_*``                   the FIFO equals the reference queue (entries, level, holding
                                registers, flag, loss counts, drops)
``a_level_range``,              the level stays within the depth and is the sum of the head, the
``a_stored_range``,             word on its way and the stored entries, which agree with the
``a_level_parts``,              pointers
``a_level_pointers``
``a_head_one``,                 the head and a word on its way never coexist, and the RAM holds
``a_head_filled``               entries only while one of them is there
``a_ram_word``                  the word read from the RAM is the one written there
``a_ram_no_collision``          the RAM is never read at the address written in the same cycle
``a_pop_head``,                 a pop finds the head loaded, and pops are never in adjacent cycles
``a_pop_spacing``
``a_drop_when_full``,           only a full FIFO drops, and a drop raises the flag
``a_drop_flags``
``a_empty_pop``,                an empty pop clears the holding registers, which change only on a pop
``a_hold_stable``
``a_refused_needs_access``      the region refuses only an access it is given
``a_one_access``                the register port never writes and reads in one cycle
``a_value_judged_ahead``        the threshold refusal registered a cycle ahead equals the
                                test of the written value in the completing cycle
``a_threshold_range``           the threshold stays within 1 to 16
=============================== =====================================================================
