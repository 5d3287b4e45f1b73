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
rules and the PPS commit wait state all live next to the state they protect. The unit is split into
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
raises ``o_hold`` in the first access cycle of a commit, which is the one wait state of the region.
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

A period or offset commit takes one wait state. The first access cycle registers the change ``D``
and, in the same cycle, the margin ``M = T - (w + G) * 2^16`` that ``T`` will have over the horizon in
the completing cycle ``w``. Only an edge can move ``T`` at the end of the first access cycle, so the
margin is formed from the next target when the comparator fires and from ``T`` otherwise. The
completing cycle then needs one addition and two sign tests (``M > 0`` and ``M + D > 0``), which is
what keeps the guard check inside one cycle. A candidate that would fall below zero fails the second
test, so a large negative change is deferred rather than applied.

The first access cycle also registers the sums that the refusal compares with
``(PPS_WIDTH + G) * 2^16``: ``P + O`` or ``P' + O`` for the next interval, ``P + O + D`` for a
deferred offset, and ``O + D`` for the range check. They are formed with the offset that follows the
first access cycle, which differs from the current one only when an edge clears it. The refusal,
which leaves through ``o_pslverr``, is then one compare deep in the completing cycle. An assertion
checks that the registered sums equal those of the completing cycle.

An immediate commit and an edge can never meet. An immediate commit needs ``T > (w + G) * 2^16``
with G of at least 16, and the comparator fires only when ``T`` is at most one cycle away. An
assertion checks this, and another checks that the interval ``I`` never falls below
``(PPS_WIDTH + G) * 2^16``.

A pulse keeps running after ``ENABLE`` is written 0. To keep a new edge from merging into it, an
enable while ``o_pps`` is still high is refused unless ``PPS_START`` is greater than the horizon
plus the remaining count plus one, and an immediate commit in that state is refused if ``M + D`` is
less than the remaining count plus two cycles. The margin was formed one cycle earlier, hence the
extra cycle. A simulation assertion checks that the comparator never fires while the pulse
register is high.

Event detector
--------------

The synchronizer flops and the previous-value flop reset to 1, so a level that is already high
when reset ends is not an event. A rising edge seen at the synchronizer output in cycle ``d`` was
first sampled high in cycle ``d - 2``, which becomes the stamp. The merge window is a 7-bit counter
that starts in the cycle after the opening edge and closes the entry after 63 cycles. The entry is
pushed to the event FIFO in ``mrl_csr`` together with any merge detected in the closing cycle.

Timing
------

The longest paths are the commit check described above, the two sums of the next target (formed in
parallel so the commit decision only selects between them) and the 64-bit epoch comparators that
feed ``o_epoch`` into ``mrl_corr``. The index compared by the arm check is kept in a register one ahead
of the sample counter, so no incrementer sits in front of that comparison.

The read multiplexers of the three parts end at the read data register of ``mrl_csr``, so no path
runs from a time register to ``o_prdata``. The commit refusal still leaves through ``o_pslverr``
without a register. In the reduced synthesis run of the register read path (see Synthesis and
timing) it is the worst endpoint, at 1.092 ns after buffering, which is under the 10% margin, and it
is listed there with a suggested cut.

Proof
-----

``formal/time/pps_schedule.sby`` proves by k-induction with SymbiYosys (depth 8, bitwuzla, so the
result holds for every reachable state) that while PPS is enabled the scheduled target stays ahead
of the cycle counter, the edge comparator never misses its cycle, the interval, the period and the
period plus the pending offset stay at or above ``(PPS_WIDTH + G) * 2^16``, the margin used by a
commit equals ``T`` minus the horizon, and an applied commit never meets an edge. It also proves
that every reported edge rises on ``o_pps``: while a pulse is high, the next edge lies after the
last cycle of that pulse, so the comparator never fires while the pulse register is high. The job
reads all five files of the unit with ``mrl_time`` as top. The properties sit in ``mrl_time_pps``,
the register port is driven by assumptions in ``mrl_time`` as ``mrl_csr`` drives it (a setup cycle
after every completed access, inputs held during the wait state), and ``mrl_time_base`` and
``mrl_time_pps`` assume that the cycle counter and the target stay below 2^60 cycles, which is more
than 400 years at 81.84 MHz. The proof takes about 5 minutes. With yices it had not finished after
20 minutes.

``formal/time/pps_schedule_reach.sby`` shows within 14 steps that an applied commit, a deferred
commit, a scheduled edge, a commit deferred with the margin exactly 0 and a commit applied with the
smallest positive margin (one 2^-16 cycle) are reachable. The last one needs 12 steps.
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
``p_pps_no_commit_clash``        an immediate commit and an edge never fall in one cycle
``p_pps_pulse_clear``            while a pulse is high, the scheduled edge lies after its last cycle
``p_pps_edge_rises``             the comparator never fires while the pulse register is high
``p_pps_pulse_width``            the output is high in the cycle after a fire
``p_commit_sums_staged``         the sums staged in the first access cycle equal those of the
                                 completing cycle
``p_commit_one_wait``            a commit takes exactly one wait state
``p_error_with_ready``           the region answers an error only with ready
``p_push_closes_window``         the event window closes in the cycle after its push
================================ =================================================================
