DDMTD unit
==========

``mrl_tts_dmtd`` measures the phase of the reference clock against the local clock with a digital
dual-mixer time-difference detector and hands every result to the core. The helper clock samples both
clocks, each sampled clock becomes a beat, and the distance between the two beats' edges, counted in
helper cycles, is their phase magnified N times. What you see in the registers and in the results is
given in the interface specification (DDMTD phase detector, Clocks and resets). This section
describes how the unit is built.

Structure
---------

The unit spans two clock domains. Everything from the samplers to the source side of the handshake
runs on ``i_clk_dmtd`` and is reset by ``i_dmtd_rst_n``. The registers, the destination side of the
handshake and the level synchronizers run on ``i_clk`` and are reset by ``i_rst_n``.

======================= ============================================================================
Module                  Contents
======================= ============================================================================
``mrl_tts_dmtd``        run handshake, copy of the fields, helper count and tag count, period
                        limits, the result handshake and the four level synchronizers
``mrl_tts_dmtd_beat``   one per beat: sampler, deglitcher, edge tag, period, range flag, silence
                        timer and lost flag
``mrl_tts_dmtd_phase``  pairing, phase and change per beat, running phase, window sum, average and
                        the result offered to the handshake
``mrl_tts_dmtd_regs``   ``DMTD_CTRL`` and its refusals, read data, holding register of the average,
                        lost count and interrupt pulses
``mrl_cdc_handshake``   request and acknowledge crossing of the 129-bit result, in ``rtl/common``
======================= ============================================================================

=================== ===== ================= ================================================================
Port                Dir   Width             Description
=================== ===== ================= ================================================================
``i_clk``           in    1                 Core clock, also sampled as the local clock
``i_rst_n``         in    1                 Core reset
``i_clk_dmtd``      in    1                 Helper clock
``i_dmtd_rst_n``    in    1                 Helper reset
``i_clk_ref``       in    1                 Reference clock, sampled as data only
``i_reg``           in    tts_reg_req_t     Register strobes of the 0x400 region
``o_rsp``           out   tts_reg_rsp_t     Read data and refusal, in the same cycle
``o_result_valid``  out   1                 One core cycle per delivered result
``o_result``        out   tts_dmtd_result_t Latest delivered result, held until the next one
``o_enabled``       out   1                 ``DMTD_CTRL.ENABLE``
``o_k``             out   5                 ``DMTD_CTRL.K``
``o_lost``          out   1                 Lost flag of either beat, 1 unless a run has started
``o_mismatch``      out   1                 Helper-ratio mismatch flag, 0 unless a run has started
``o_irq_ref_lost``  out   1                 One-cycle pulse on a rise of ``o_lost`` while enabled
``o_irq_mismatch``  out   1                 One-cycle pulse on a rise of ``o_mismatch``
=================== ===== ================= ================================================================

Runs
----

The core and the helper agree on every run with a four-phase handshake of two levels. The core raises
its run request one cycle after ``ENABLE`` rises, but only once it has seen the helper stopped and
its guard, described below, has run out. It drops the request in the cycle after ``ENABLE`` falls.
The helper takes the request through an ``mrl_sync`` and starts running when the request is up and
its side of the result handshake is idle, with no request or acknowledge up. It stops as soon as it
sees the request low. Its running level returns to the core through an ``mrl_sync`` whose reset
value is 1, so after a core reset the core waits until it has really seen the helper stopped.

The run has started, for the core, once it sees the helper running while its own request is still up
and ``ENABLE`` is 1. Only then does the core take results and show the helper's flags. Every helper
block below uses the running level as its enable.

This ordering covers the short disable. When ``ENABLE`` falls and rises again before the helper has
noticed, the core holds its request low until the helper has stopped, so the helper always restarts
with cleared beats, stages and flags. A result that the helper took just before it stopped is still
open in the result handshake. The helper does not run again until that transfer has closed, and the
core does not take results until the helper runs, so the core acknowledges that result without
taking it. For the same reason the lost flag that the stop raises is high before the new run starts,
so it is never counted, and the mismatch and range flags have been cleared by the time they are shown
again. The DDMTD cannot start again while the helper clock is stopped.

The hold alone is not enough when a request is withdrawn a few cycles after it was raised. The
request can already sit in the helper's synchronizer, and the helper then runs the withdrawn request
for a helper cycle or two. That running level reaches the core up to about four helper cycles and
three core cycles after the withdrawal. In the helper the request passes two synchronizer flops with
up to a cycle of phase and then ``running_r``, and in the core the level passes two synchronizer
flops with up to a cycle of phase. A core that saw the helper stopped before the level arrived would
raise its next request and take the level as the start of the new run. With ``GLITCH`` of 1 both
beats can rise inside such a short run, and the restart of the beats would then count as a loss.

The core therefore keeps a guard counter, ``guard_r``. It is loaded with ``GUARD`` = 16 when the core
withdraws a request and during a core reset, counts down every cycle, and the core raises a request
only when the counter reads 0 and the helper is seen stopped. With all clocks near 125 MHz the round
trip is about seven core cycles, so 16 leaves a wide margin. The cost is that an enable within 16
cycles of a disable or of the end of a core reset starts its run up to 16 cycles later.

Beats
-----

Each beat has its own ``mrl_tts_dmtd_beat``. The sampler is an ``mrl_sync`` whose data input is the
sampled clock. That path is the one untimed path of the method, and its delay from the clock net must
be matched between the two instances in layout, because a difference appears as a constant phase
offset.

The deglitcher holds the declared level and counts consecutive samples of the other level. On the
G-th it changes the declared level. A rising declaration carries the helper count of the first of
those samples. Because the G samples are G consecutive enabled cycles, that count is the helper count
less G − 1, which ``mrl_tts_dmtd`` keeps in a second counter for both beats. The declared level
starts high at enable, so a beat that is high at that moment gives no edge.

A counted edge registers its tag and its period, and one cycle later the range flag. The period is
the 24-bit difference of two tags saturated to 18 bits. It is kept only when the beat was not lost
before the edge, and it reads 0 otherwise. The range compare works on the registered period, which
keeps the subtraction and the compares in separate cycles. The reference beat's range flag is the
helper-ratio mismatch flag, with limits N − N/16 and N + N/16. The local beat's flag is
``LOCAL_RANGE``, with limits N − N/4 and N + N/2. All limits are sums of shifts of N.

A silence counter counts helper cycles since the last counted edge. When it reaches 2N − 1 in a cycle
without an edge, the beat is lost, its period reads 0 and the next rising declaration is not counted.
A clock that stopped low and starts again makes a rising step anywhere in its beat, and a tag taken
there would pair into a wrong phase and a wrong period. The rise after it is a real beat edge, so a
stopped clock is counted again within two beats of its restart.

Phase pipeline
--------------

A reference edge strobe makes a result when the local beat is not lost. The local tag used is the one
registered with the latest local edge, which includes a local edge declared in the same cycle as the
reference edge. The result then passes five helper stages.

===== ==========================================================================================
Stage Contents
===== ==========================================================================================
1     φ and Δ. φ is the 16-bit difference of the low tag bits shifted left by 16 − k, and Δ is
      φ minus the previous φ, or 0 on the first result of a run
2     running phase U (48 bits), set to φ on the first result of a run, else U + Δ
3     low 28 bits of the window sum and their carry, window count, window start and close
4     high 28 bits of the window sum
5     average, ``average_valid``, ``seq`` and the periods and flags of both beats
===== ==========================================================================================

Only the low 16 bits of the tags enter the phase, because N divides 2^16. The wrap of φ_h into
[−N/2, N/2) is the signed reading of the low k bits of the difference, and the shift places them at
the top of the 16-bit phase. The change per beat is the difference of two phases read as a signed
16-bit number, which equals Δ·2^(16−k) because Δ never leaves [−N/2, N/2).

Two reference edges are at least two helper cycles apart, because a rise needs a fall between them.
Every stage therefore holds one result at a time, and stage 4 can read the running phase of the same
result as stage 3. An assertion checks the spacing.

Stage 5 sets a pending flag, and the result is offered to the handshake while that flag is set and no
stage holds a newer result, because stage 1 already holds part of the newer one. A result that
completes before the handshake has taken the previous one replaces it, and ``seq`` shows the gap.
Disabling clears the flag and every stage.

A result is offered six helper cycles after the reference edge is declared and reaches the core three
or four core cycles later. The declaration comes G − 1 helper cycles after the first high sample,
which is two helper cycles after the sampled clock edge.

Averaging
---------

The window count restarts with every run, so every window holds results of one run. The window sum
is 56 bits wide, which holds 256 values of U without overflow. It is added in two halves of 28 bits
over stages 3 and 4, to keep each addition well inside the helper cycle. The average is the sum
shifted right by m, arithmetic, cut to 48 bits. It is loaded only when a window closes, so the
``average`` field of a result that closes no window carries the latest closed window. It reads 0
after a helper reset until the first window closes.

Crossings
---------

================================ ========= ========= ===================================================
Signal                           From      To        Crossing
================================ ========= ========= ===================================================
run request                      core      helper    ``mrl_sync``
running                          helper    core      ``mrl_sync`` with a reset value of 1
``K``, ``M``, ``GLITCH``         core      helper    copied into helper registers while the helper is
                                                     stopped
result                           helper    core      ``mrl_cdc_handshake``, 129 bits
``LOST_REF``, ``LOST_LOCAL``     helper    core      ``mrl_sync`` with a reset value of 1
``MISMATCH``, ``LOCAL_RANGE``    helper    core      ``mrl_sync``
``i_clk``, ``i_clk_ref``         clock     helper    sampled as data by the samplers, untimed
================================ ========= ========= ===================================================

The first flop of every ``mrl_sync`` has no reset, so its data pin is driven by wire, and it keeps
sampling through a reset. A reset value is taken by the later stage, which refills from the first
flop after the reset. From the second cycle after a reset the output can therefore show a sample
taken in the last cycle of the reset, which is a real sample of the crossing level and is read like
any other.

The fields are copied while the helper is stopped, rather than read directly. A write that disables
the DDMTD can be followed two core cycles later by a write of new fields while the helper still runs,
and the copy keeps those helper cycles on the old fields. The fields cannot change while the core
requests a run, and the helper starts at least two helper cycles after its synchronizer first samples
the request, so in every run that the core still requests at its start the fields are stable for at
least two helper cycles before the copy. The synchronizer can still hold a request that a disable or
a core reset has just withdrawn. The helper can then start a short run and copy the fields in the
cycle in which a write or the core reset changes them, but the core takes no result from that run.
The copy is constrained like the first flop of a synchronizer, one helper period, datapath only.

The handshake's destination side is held in reset by ``i_rst_n`` and until the run has started. A
destination in reset acknowledges and drops every request it sees, so a result in flight when you
disable the DDMTD, or when the core resets, is dropped whole, and the helper is never stalled.

The four flags are shown only while the run has started. Otherwise ``LOST_REF`` and ``LOST_LOCAL``
read 1 and ``MISMATCH`` and ``LOCAL_RANGE`` read 0, in the status, on ``o_lost`` and ``o_mismatch``,
and to the interrupt edge detectors. The synchronizers refill after a core reset while the flags are
hidden, so a refill raises no event.

Handshake
---------

``mrl_cdc_handshake`` raises a request with its data held in unreset flops, and the destination
captures the data once it sees the request through two flops, then acknowledges. The request falls
when the source sees the acknowledge, and the acknowledge falls when the destination sees the request
low. A new value is accepted only after both have fallen.

Three rules keep this safe when either side resets alone.

* The destination's request synchronizer is not reset, so after a destination reset it shows the
  real request at once. During a destination reset every request seen is acknowledged and dropped,
  and the acknowledge of a request taken before the reset stays up while that request does. A request
  is therefore never taken twice, and a request accepted after the reset ends is delivered.
* After a source reset the source waits seven source cycles before accepting. A request raised before
  the reset may still sit in the destination's synchronizer and be taken after the reset, and its
  acknowledge has to reach the source before a new request is raised. Seven cycles cover a
  destination clock down to half the source clock.
* The source loads no data while in reset.

Two conditions apply. At power-up both sides must be reset together, for at least three cycles of
each clock after the other side's reset has started, so that the unreset synchronizer holds a real
request. For a source reset alone, the source clock must not be more than twice as fast as the
destination clock. Here the source is the helper, which runs at f·N/(N+1) against a core clock
within the pull-in range of f, so the condition holds with a wide margin.

The earlier version of the handshake, which rearmed the destination from the reset value of its
request synchronizer, failed the proof below. After a short destination reset that followed a take,
the source could accept a value with a stale view of the destination, abandon it, and have the
destination take it anyway, and the next value's request then merged with the old one, so the next
value was lost and its data changed in the cycle of a capture. A value presented while the source
was in reset could also be loaded and then delivered by a request still in flight, although it was
never accepted.

Resets
------

========== ========================================================================================
Reset      Effect
========== ========================================================================================
core       ``DMTD_CTRL`` takes its reset value and the run request falls, so the helper stops within
           three helper cycles. The handshake's destination resets and drops a result in flight. The
           lost flags read 1 and the others 0 until a new run has started, and the latest result
           reads 0 until the next one arrives. The first register access after the reset is served
           normally.
helper     The samplers, deglitchers, counters, stages and the source side of the handshake restart.
           The lost flags are reset to 1, so the core sees them while the reset lasts, and ``seq``
           restarts at 0 with the first result. A result whose request the core has already sampled
           is delivered whole, and one that has not reached the core is dropped whole. The run
           request stays up, and the helper runs again once the handshake's source has waited out
           its seven cycles. The core counts the rise of the lost flag as a loss.
========== ========================================================================================

Registers
---------

``mrl_tts_dmtd_regs`` refuses a write of ``DMTD_CTRL`` with ``K`` outside 10 to 16, ``M`` above 8,
``GLITCH`` of 0, or a change of any field while ``ENABLE`` is 1 either in the register or in the
written value. ``K`` is bits 8:4 and ``M`` bits 15:12, because ``K`` of 16 needs five bits.

The range tests and the compare of the written fields with the held ones are made a cycle ahead,
in every cycle of the transfer, and registered, so the written value never reaches
``o_rsp.refused`` in the completing cycle. The compare uses the fields that the next cycle will
hold, which are the held ones or, when ``i_rst_n`` is low, the reset values. No write completes in
the cycle before another write completes, so nothing else can change them in between. In the
completing cycle only the registered results and ``ENABLE`` are combined. The assertion
``p_value_judged_ahead`` checks in every write of ``DMTD_CTRL`` that the registered results equal
the tests of the written value against the fields of the completing cycle.

The latest result is the handshake's output register, so no copy is kept. It reads 0 until the first
result after a core reset. A read of ``DMTD_AVERAGE_LO`` copies bits 47:32 of the latest average into
the holding register that ``DMTD_AVERAGE_HI`` reads. ``DMTD_LOST_COUNT`` and ``o_irq_ref_lost`` take a
rise of the shown lost flag only while ``ENABLE`` is 1. Disabling the DDMTD raises the flag in the
cycle in which ``ENABLE`` is already 0, and a new run starts with the flag already high, so neither
counts.

Testbench
---------

The bench in ``dv/tts_dmtd`` runs each test in its own simulation with ``make test-tts_dmtd``. Its
clocks are classes with a period, a phase, a frequency offset and Gaussian jitter, placed at 1 fs
resolution, with the helper at f·N/(N+1). A register driver strobes ``i_reg`` as the APB slave
does, with the setup phase on ``i_setup`` in the cycle before. The model is written from the interface specification. It predicts each phase within one helper
cycle of the true phase at the result's arrival, and the change per beat, the running phase, the
window averages, the flags and the numbering bit for bit from the received phases.

======================== ======================================================================================
Test                     Checks
======================== ======================================================================================
``phase_sweep``          64 phases over a whole cycle at N = 2^10, through the wrap, and the running phase
                         advancing by the whole sweep
``averaging``            M of 1, 4, 32 and 256 with a drifting phase that crosses the wrap
``periods``              both periods at 0 and ±100 ppm local offset
``lost_ref``             the reference stopped and restarted: flag timing, status, count, interrupt, new run
``lost_local``           the same for the local clock, which also stops the core
``mismatch``             no mismatch at ±10 ppm at N = 2^14, and helpers at N = 1152, 1056 and 1100 for
                         N = 1024 (flagged, cleared, flagged)
``local_range``          the local range flag at +400, −300 and −350 ppm
``k_range``              phase and period at k of 10, 12 and 16
``glitch``               10 ps RMS jitter on every clock: G of 1 makes extra edges, G of 8 keeps every result
``reset_helper``         helper resets timed after the crossing's request and inside the stages, one loss
                         counted for each
``reset_core``           core resets timed after the crossing's request, first access after the reset
``reset_core_start``     core resets 0 to 7 cycles after an enable, while the helper starts its run: first
                         access, no result while disabled, a new run after the next enable
``registers``            reset values, field refusals, read-only and unmapped addresses, holding register
``handshake``            the proof harness below with random clocks and resets, and a scoreboard of every item
``quick_reenable``       a disable and an immediate enable, 0 to 11 cycles after a reference edge: no result
                         of the old run after the enable, a new run, no loss counted
``reset_flags``          a helper at f/1.1 flags both ranges, then a core reset of 1 or 2 cycles or a disable:
                         status 0x3 from the first access, no mismatch level or event
``fields_after_disable`` new fields written two cycles after a disable that follows an enable by two cycles,
                         and two cycles after a disable, an enable and a disable 12, 14 and 18 cycles after an
                         enable, each at 40 helper phases: every write accepted, ``DMTD_CTRL`` and status, no
                         result while disabled, and in every fifth round a new run on the new fields, with its
                         window and a latency moved by the change of ``GLITCH``
``restart_in_flight``    an enable, a disable and an enable with ``GLITCH`` of 1 after a long disable, back to
                         back or with one or two idle cycles between the writes, the first completing 16 cycles
                         before to 16 cycles after a local beat edge, with the reference 2 to 5 ps late and a
                         drawn helper phase (both beats in one helper cycle in three of four sweeps), 396
                         trials: no loss counted or interrupt raised, status clear and a result within two
                         beats, no result whose reference edge came before the last enable, one new run
======================== ======================================================================================

Measured by ``make test-tts_dmtd``, the worst phase error of the sweep is 5.56 ps at N = 2^10, where
one helper cycle is 7.81 ps, and the error at N = 2^16 is 0.024 ps against a resolution of 0.122 ps.
With 10 ps RMS jitter on every clock and G of 8, the single-beat error is 15.75 ps RMS and 30.94 ps
at worst over 40 results.

Proof
-----

``formal/tts/handshake.sby`` proves the handshake with PDR (``abc pdr``), so the result holds for
every reachable state. The harness ``mrl_cdc_handshake_check`` models both clocks as free inputs on
the formal global clock, with both resets free after power-up and the source clock at most twice as
fast as the destination clock. It tracks one value, chosen freely at its acceptance, and proves that
it is delivered at most once and only after it was accepted, with the data that was accepted, that no
later value overtakes it and no earlier value follows it. When it was accepted with the destination
out of reset and neither side resets before delivery, it is delivered within six destination cycles.
The data never changes in the destination cycle that ends with its capture.
``formal/tts/handshake_dst_reset.sby`` proves the same with no bound on the clocks and the source
reset only at power-up, which shows that destination resets are safe at any clock ratio.
``formal/tts/handshake_reach.sby`` covers, within 60 steps, a clean delivery, a clean delivery after a
source reset and after a destination reset, and the delivery of a value that a reset excused. The
harness also holds the same properties as concurrent assertions, which the ``handshake`` test runs.
``make formal`` runs all three jobs. Each takes a few seconds.

Assertions
----------

============================ ==========================================================================
Property                     Meaning
============================ ==========================================================================
``p_run_below_glitch``       the deglitcher's run count stays below G
``p_edge_spacing``           two counted edges of one beat are never in consecutive cycles
``p_lost_after_silence``     a beat is lost only after a silence of 2N helper cycles
``p_rearm_while_lost``       an ignored rise only follows a loss
``p_stage_spacing``          a new reference edge never meets a result in stage 1
``p_first_no_delta``         the first result of a run has no change
``p_offer_stable``           an offered result holds until taken or replaced
``p_result_spacing``         two results never reach the core in consecutive cycles
``p_run_count``              the tag count trails the helper count by G − 1 while a judged run runs
``p_fields_held``            the helper's copy of the fields holds while running, from before the start
                             of a judged run
``p_fields_copied``          the copy at the start of a judged run holds the fields of its request
``p_run_after_stop``         the core raises its run request only after it has seen the helper stopped
                             and the guard has run out
``p_guard_on_withdrawal``    a withdrawn run request loads the guard with 16
``p_run_after_round_trip``   when the core raises its run request, the request synchronizer, the
                             helper's running level and the running synchronizer are all low
``p_started_in_run``         the run has started only while the core requests it
``p_running_after_idle``     the helper starts running only with an idle result handshake
``p_fields_stable``          the register fields never change while enabled
``p_value_judged_ahead``     the control refusals registered a cycle ahead equal the tests of the
                             written value against the fields of the completing cycle
``p_fields_in_range``        the register fields stay in their ranges
``p_one_access``             the register port never writes and reads in one cycle
``p_data_stable``            the handshake's data holds while its request is up
``p_take_once``              the handshake's destination takes a request once
``p_ack_needs_req``          the acknowledge only rises after a request was seen
============================ ==========================================================================

``p_lost_after_silence`` is not checked in the first cycle after a reset or a disable of the beat,
because both raise the lost flag.

``p_run_after_round_trip`` reads the helper's request synchronizer and running level on the core
clock, so it checks the round trip at the clocks of each test rather than for every clock ratio.

The field checks judge a run when one unbroken run request is up at its start edge and at the helper
edge before it. The checker numbers the core's requests, keeps the fields of each, and reads the
request on the helper clock without a synchronizer, as the copy reads the fields. In a judged run
the copy must hold the fields of its request from the start, the copy before the start must equal
it, and the tag count must trail by that request's G. Every run that the core takes results from is
judged. A run that the helper starts from a request already withdrawn by a disable or a core reset
is not judged, because its copy can catch a field write or the core reset. Such a run stops a few
helper cycles later and delivers no result. In every running cycle after the first, judged or not,
the copy must hold.
