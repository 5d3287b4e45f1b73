Time unit
=========

``mrl_time`` keeps the receiver time base. It counts cycles and baseband samples, places
measurement epochs on sample indices, drives the 1PPS output on a computed cycle and stamps the
events on ``i_event``. What firmware sees of it is given in the interface specification (Measurement
epochs, 1PPS, Events). This section describes how the unit is built.

Structure
---------

The unit has a register port for the time region (0x100 to 0x17F). ``mrl_csr`` decodes the APB
address and forwards accesses to the region on that port, so the time registers, their refusal
rules and the PPS commit wait states all live next to the state they protect. The unit is split into
four modules and a package.

=================== ===============================================================================
Module              Contents
=================== ===============================================================================
``mrl_time``        register decode, refusal of unknown and read-only addresses, read data merge,
                    the three parts below
``mrl_time_base``   64-bit cycle and sample counters, cycle stamp of the last accepted strobe, epoch
                    scheduler, holding registers of ``TIME_CYCLE``, ``TIME_SAMPLE`` and
                    ``EPOCH_NEXT``
``mrl_time_pps``    PPS target, interval, period, pending offset, commit staging and check, edge
                    comparator, pulse counter, residual, holding registers of ``PPS_NEXT`` and
                    ``PPS_EDGE``
``mrl_time_event``  ``mrl_sync`` with a reset value of 1, rising edge detector, merge window
``mrl_time_pkg``    register offsets and the widths of the PPS arithmetic
=================== ===============================================================================

``mrl_time`` judges whether an address exists and whether it may be written. Each part judges the
writes to its own registers (``o_refused``), acts on the accepted write and read strobes that
``mrl_time`` forms (``i_write``, ``i_read``), and returns the read data of its own addresses and 0
for every other address, so ``mrl_time`` merges the read data with an OR. ``mrl_time_pps`` also
raises ``o_hold`` in the first two access cycles of a commit, which are the wait states of the
region.
The cycle counter reaches the PPS and event parts as ``i_cycle``.

Every holding register resets to 0 and is loaded only by a read of its ``_LO`` word, so a ``_HI``
read before any ``_LO`` read returns 0.

Counters
--------

The cycle counter is held at 0 for one extra cycle when reset ends, so it reads 0 in the first cycle
after ``i_rst_n`` is sampled high. The sample counter advances on every baseband strobe and is the
index that ``mrl_fe`` and ``mrl_corr`` see with it. The cycle stamp of a sample is taken from the
accepted strobe (``o_sample_accept`` of ``mrl_fe``) rather than computed from the baseband strobe,
so it does not depend on ``FE_LATENCY``.

Epoch scheduler
---------------

Both comparators are 64-bit equalities against the sample counter, evaluated in the cycle of the
baseband strobe, so ``o_epoch`` reaches ``mrl_corr`` together with ``i_bb_valid``. The minimum
spacing of 32 samples is checked with a 6-bit counter of strobes since the last taken epoch, which
avoids a 64-bit subtraction. The header values (index, stamp, sequence, dropped count) are
registered when an epoch is taken and held until the next one, which is at least 32 samples later
and therefore after the record copy.

An assertion checks that the latch bank is never busy when an epoch passes the spacing test. It
relies on ``mrl_corr`` latching all channels and ``mrl_csr`` copying the 86 words within
160 cycles.

PPS scheduler
-------------

The target is an 80-bit value (64 cycle bits and 16 fraction bits). The edge comparator compares the
cycle counter with ``ceil(T) - 1``, which is computed in a register one cycle after every change of
the target. The match fires in the cycle before the edge, so the pulse register is high exactly in
the edge cycle. ``PPS_STATUS.SCHEDULED`` is low while that register is stale, and the comparator is
disabled then. The next target is added in the firing cycle. A deferred commit that completes in
the same cycle is folded into that addition, which makes the rule of the specification exact
without a second adder.

A period or offset commit takes two wait states, and its outcome is registered before the
completing cycle ``w``, so ``o_pready`` and ``o_pslverr`` of a commit come from flops.

The first access cycle registers the change ``D``, the test of a new period against
``(PPS_WIDTH + G) * 2^16``, the target ``T + P + O`` that an edge in the next cycle would set, and
``w + G``, formed from the cycle counter plus two.

The second access cycle judges the commit on the state of cycle ``w`` and registers the decision.
Only an edge in that cycle can change the state before ``w``. It moves ``T`` to the target staged in
the first access cycle, sets ``I`` to ``P + O``, spends the offset and starts a pulse. Multiplexers
on the comparator match therefore form ``T``, ``I``, ``O``, the span ``P + O`` and the pulse count
of cycle ``w``, and the rule of the specification is applied to them: the commit applies when
``T > H`` and ``T + D > H``, with the horizon ``H = (w + G) * 2^16`` taken from the register of the
first access cycle. The margin ``T + D - H`` is one three-input addition after a multiplexer. A candidate
that would fall below zero fails the margin test, so a large negative change is deferred rather
than applied. The span ``P + O + D`` of cycle ``w`` is registered with the decision.

The multiplexers are not driven by the comparator itself, because its 64-bit compare with the cycle
counter would then lie in series with the margin sum. A flop holds the match one cycle early
instead. In every cycle it compares ``ceil(T) - 1`` of the present target with the counter plus one,
which for the whole cycles of ``T`` is the counter plus one when ``T`` has a fraction and plus two
when it has none, so the target reaches the compares straight from its flops and the fraction only
picks a result. The flop is cleared while PPS is disabled, in a firing cycle and in the cycle of an
applied commit, so it equals the comparator of the next cycle. The write strobe is left out, so a
disable written in the cycle before can leave the flop set while the comparator stays low. Only the
second access and completing cycles of a commit read the flop, and no write completes in the cycle
before either of them.

Cycle ``w`` applies the registered decision. An applied commit adds ``D`` to ``T`` and ``I``, and a
deferred offset commit adds ``D`` to ``O``. A deferred commit that meets an edge in cycle ``w`` is
folded into the next target through the registered span. The decision is taken from the stage flags
rather than from the write strobe of the port, so the late strobe never selects an adder operand. The
port holds the commit in that cycle, and the write is accepted exactly when the registered refusal
is low.

An applied commit and an edge can never meet. An applied commit needs ``T > (w + G) * 2^16`` with G
of at least 16, and the comparator fires only when ``T`` is at most one cycle away. An assertion
checks this, and another checks that the interval ``I`` never falls below
``(PPS_WIDTH + G) * 2^16``.

A write never completes in the cycle after another one, because every APB access has a setup cycle.
The enable refusal is therefore judged one cycle ahead from the start, the period, the counter and
the pulse of the next cycle, and registered, so it leaves a flop as well. A pulse keeps running
after ``ENABLE`` is written 0. To keep a new edge from merging into it, an enable while ``o_pps`` is
still high is refused unless ``PPS_START`` is greater than the horizon plus the remaining count plus
one. A flag set by every accepted enable and cleared by the next edge marks such a pulse. While
that pulse is high in cycle ``w``, an applied commit is refused unless the margin ``T + D - H`` is greater than
the pulse count of the second access cycle times 2^16, which places the edge cycle of ``T + D``
after ``w + G + n + 1``. A pulse of the running schedule needs no such test, because it began at the
edge of ``T - I`` and the interval test keeps ``I + D`` at or above ``(PPS_WIDTH + G) * 2^16``. A
simulation assertion checks that the comparator never fires while the pulse register is high.

Event detector
--------------

The synchronizer's first flop has no reset, so ``i_event`` reaches its data pin by wire. It keeps
sampling through the reset, and in cycle 0 the synchronizer output carries the sample of cycle -2,
taken while ``i_rst_n`` was low. The second flop and the previous-value flop reset to 1, and a
two-flop shift register that starts after reset holds the previous-value flop at 1 through cycle 1.
The first sample that can count as low is therefore the one taken at the edge that ends the reset,
and a level that is high at that edge is not an event. A rising edge seen at the synchronizer output
in cycle ``d`` was first sampled high in cycle ``d - 2``, which becomes the stamp. The merge window
is a 7-bit counter that starts in the cycle after the opening edge and closes the entry after 63
cycles. The entry is
pushed to the event FIFO in ``mrl_csr`` together with any merge detected in the closing cycle.

Timing
------

The longest paths inside the unit are the sums of the next target (formed in parallel so the commit
decision only selects between them), the early comparator match and the horizon of a commit, the
registered enable refusal, the judge of the second access cycle and the 64-bit epoch comparators
that feed ``o_epoch`` into ``mrl_corr``. The judge starts at flops of ``mrl_time_pps`` only, so the
cycle counter, which fans out to every part, is never on its path. The counter plus one and plus
two, which the early match, the horizons and the edge stamp use, are built from prefix networks of
six OR levels, because the mapped adders ripple a constant carry through all 64 bits. The index compared by the arm check
is kept in a register one ahead of the sample counter, so no incrementer sits in front of that
comparison.

The read multiplexers of the three parts end at the read data register of ``mrl_csr``, so no path
runs from a time register to ``o_prdata``. The refusal of a PPS commit or enable leaves a flop and
passes only the address decode of the port and the region select of ``mrl_csr`` on its way to
``o_pslverr``. The epoch control refusal is still judged in the access cycle from the sample index
and ``i_bb_valid``, as the zero wait states of that write require. Both candidate indices are
compared, and ``i_bb_valid`` only selects between the results.

``make synth-unit UNIT=mrl_time`` gives these figures at the slow corner. The ports of the unit get
the budgets of chip ports, so paths from an input to an output have 4.887 ns.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Cells, every module of ``mrl_time``
     - 25,496
   * - Flops
     - 1,855
   * - Cell area
     - 0.312 mm²
   * - Worst setup slack, as mapped
     - 0.400 ns
   * - Worst setup slack after buffering
     - 1.465 ns (``i_reg_addr`` to ``o_reg_rdata``)
   * - Setup endpoints under 1.222 ns, as mapped
     - 14
   * - Setup endpoints under 1.222 ns after buffering
     - 0

The endpoints under the margin as mapped are all paths from ``i_reg_addr`` to ``o_reg_error`` or
``o_reg_rdata``, whose unbuffered fanout buffering removes. The worst path after buffering runs
from ``i_reg_addr`` through the address decode of ``mrl_time_pps`` to ``o_reg_rdata``. The 20 worst endpoints after buffering
are all outputs, so no register of the commit judge is among them.

Proof
-----

The PPS proofs are split into lemmas about the registers of a commit and a proof of the schedule.
Each is a SymbiYosys job under ``formal/time`` that proves its properties by k-induction with
bitwuzla, so the result holds for every reachable state. Every job reads all five files of the unit
with ``mrl_time`` as top, and defines choose the properties it proves. The register port is driven
by assumptions in ``mrl_time`` as ``mrl_csr`` drives it (a setup cycle after every completed access,
inputs held during wait states), and ``mrl_time_base`` and ``mrl_time_pps`` assume that the cycle
counter and the target stay below 2^60 cycles, which is more than 400 years at 81.84 MHz.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Job
     - Depth
     - Proves
   * - ``pps_stage_delta``
     - 3
     - the staged change equals ``P' - P`` or ``O'`` of the held write, and the staged floor test
       equals that of ``P'``, in the second and completing cycles
   * - ``pps_stage_target``
     - 3
     - the staged target equals ``T + P + O`` whenever the comparator fires in the second access
       cycle
   * - ``pps_stage_span``
     - 3
     - the registered span equals ``P + O + D`` in the completing cycle, and the early comparator
       match equals the comparator in the second access and completing cycles
   * - ``pps_enable_check``
     - 3
     - the registered enable refusal equals the rule whenever the port is selected while PPS is
       disabled
   * - ``pps_commit_decision``
     - 3
     - the early comparator match equals the comparator in the second access and completing cycles,
       the registered horizon equals ``w + G`` while PPS is enabled, the registered decision
       (applied or deferred, refused or not) equals the rule of the completing cycle, and the width
       and guard stay legal
   * - ``pps_schedule``
     - 3
     - while PPS is enabled, the target stays ahead of the cycle counter, the edge comparator never
       misses its cycle, the interval, the period and the period plus the pending offset stay at or
       above ``(PPS_WIDTH + G) * 2^16``, and an applied commit never meets an edge
   * - ``pps_pulse``
     - 3
     - every reported edge rises on ``o_pps``: while a pulse is high, the target lies after the
       last cycle of that pulse, so the comparator never fires while the pulse register is high,
       and while a pulse of the running schedule is high, ``T - I`` lies after the cycle before its
       edge

The lemma jobs assume nothing but the port rules and the range of the counter and the target. The
schedule job takes the lemmas as assumptions, because their own jobs prove them, and the pulse job
takes the lemmas and the schedule properties the same way. No job assumes a property that depends
on its own, so the chain is sound. Trial runs with every lemma asserted again in the schedule job,
and with the schedule and pulse properties in one job, had not finished after 10 minutes. The pulse
job keeps the last cycle of a pulse in a register of the proof, loaded when the comparator fires, so
the solver does not have to add the cycle counter and the pulse count in every step. Every job also
proves that the port holds the commit through both wait states and that the commit is applied
exactly when the port accepts the write.

In a ``make formal`` run of 21 December 2026 on an 8-core machine shared with other jobs, the nine
time jobs took 6 s (``pps_stage_delta``, ``pps_stage_target``) to 62 s (``pps_pulse``) each, except
``pps_edge_reach`` with 185 s, and the target passed all 20 jobs in 830 s.

``formal/time/pps_schedule_reach.sby`` shows within 16 steps that an applied commit, a deferred
commit, a scheduled edge, a commit deferred with the margin exactly 0 and a commit applied with the
smallest positive margin (one 2^-16 cycle) are reachable. The last one needs 14 steps.
``formal/time/pps_edge_reach.sby`` defines ``FORMAL_EDGE`` and shows with bitwuzla that an edge
fires, which takes 22 steps after reset because the guard is at least 16 cycles.

The proof found one fault, since fixed: a period commit was checked only as ``P + O``, so with a
positive offset pending a period below the width plus the guard was accepted, and the interval after
the next edge, where the offset is spent, was too short. The period is now checked alone as well.

Assertions
----------

================================ =================================================================
Property                         Meaning
================================ =================================================================
``p_epoch_on_strobe``            an epoch comes only with a strobe, a free bank and FIFO room
``p_epoch_spacing_covers_busy``  an epoch that passes the spacing test never finds the bank busy
``p_pps_interval_floor``         the interval stays at or above width plus guard
``p_pps_period_floor``           the period and the next span stay at or above width plus guard
``p_pps_target_ahead``           the scheduled target stays ahead of the cycle counter
``p_pps_fire_not_late``          the scheduled edge is never in the past
``p_pps_no_commit_clash``        an applied commit and an edge never fall in one cycle
``p_pps_pulse_clear``            while a pulse is high, the scheduled edge lies after its last cycle
``p_pps_edge_rises``             the comparator never fires while the pulse register is high
``p_pps_pulse_width``            the output is high in the cycle after a fire
``p_commit_sums_staged``         the change and the sums staged in the first access cycle equal
                                 their rules in the second and completing cycles
``p_commit_judged_ahead``        the early comparator match equals the comparator in both cycles
                                 that read it, and the registered horizon equals ``w + G``
``p_commit_decision``            the registered decision equals the rule of the completing cycle
``p_commit_two_waits``           a commit takes exactly two wait states
``p_commit_with_write``          a commit is applied exactly when the port accepts its write
``p_enable_judged``              the registered enable refusal equals the rule whenever the port is
                                 selected while PPS is disabled
``p_error_with_ready``           the region answers an error only with ready
``p_push_closes_window``         the event window closes in the cycle after its push
================================ =================================================================
