Time of day unit
================

``mrl_tts_tod`` keeps the time of day of the time-transfer core, applies sets, steps and slews to it,
and drives the 1PPS output. Its registers, the arithmetic of the counter and the rules for the
pulse are given in the core's interface specification (Time of day). This section describes how the
unit is built and how you can check it.

Structure
---------

The unit is split into two modules. ``mrl_tts_tod`` answers the register port of the time of day
region (0x100 to 0x1FF) and holds the settings, the shadow and the holding registers of the wide
reads. ``mrl_tts_tod_count`` holds the time itself and everything that changes it every cycle.

======================= =====================================================================
Module                  Contents
======================= =====================================================================
``mrl_tts_tod``         address decode, refusals, settings, shadow, slew offset and rate,
                        holding registers of ``TOD_NS`` and ``PPS_RESIDUAL``, read data
``mrl_tts_tod_count``   seconds, nanoseconds and fraction, addend register, set and step
                        stage, slew remainder, pulse, residual and the PPS counters
======================= =====================================================================

Ports
-----

================================ ===== ====== =====================================================
Port                             Dir   Width  Description
================================ ===== ====== =====================================================
``i_reg``                        in    struct Register request from ``mrl_tts_csr``
``o_rsp``                        out   struct Answer in the same cycle (refusal and read data)
``i_servo_rate``                 in    32     Servo output Rs, signed, 2^-32 ns per cycle
``i_servo_rate_enable``          in    1      Rs is added to the addend
``i_step_valid``                 in    1      Servo step strobe
``i_step_offset``                in    48     Servo step D, signed, 2^-16 ns
``o_time``                       out   94     T(c) with the fraction cut to 16 bits
``o_addend``                     out   37     A(c), 2^-32 ns
``o_second``                     out   30     S, the second length in ns
``o_second_write``               out   1      A ``TOD_SECOND`` write is accepted, so S takes
                                              ``o_second_wdata`` in the next cycle
``o_second_wdata``               out   30     Bits 29:0 of the written value
``o_valid``                      out   1      The time of day has been set
``o_pps``                        out   1      Pulse output
``o_pps_fine``                   out   20     Residual of the latest edge, 2^-16 ns
``o_tod_sec``, ``o_tod_ns``      out   48, 30 T(c).sec and T(c).ns
``o_irq_pps``                    out   1      One-cycle pulse in the edge cycle
``o_irq_slew_done``              out   1      One-cycle pulse in the cycle that adds the last
                                              slew amount
================================ ===== ====== =====================================================

Counter
-------

The time is kept as a 48-bit second count and a 62-bit sub-second value, the nanoseconds above
the 32 fraction bits. Every cycle three sums of the sub-second value, the addend and the pending
step are formed by separate adders: the sum itself, the sum less S·2^32 and the sum less 2·S·2^32.
The sign bits of the last two choose the result, so the carry at S only selects among finished
sums and never follows the addition. Without a step only the first two are used, which is the carry
rule of the specification. The second count is formed the same way, as the seconds plus the step's
seconds and adjustment plus 0, 1 or 2.

Every sum of three or more terms is written as carry-save rows (a 3:2 compressor per bit) that feed
one two-operand adder, and S is subtracted as its complement with the carry-in placed on the free
low bit of the carry row. The synthesis flow maps a plain sum of three or four terms to a much
slower chain.

The addend A is a register. Its next value is the sum of the increment, ``TOD_RATE``, the servo
rate when it is enabled and the slew amount of the cycle, taken in 38 bits. A negative sum is
replaced by 0, so the time never runs backward even when ``TOD_RATE`` and the servo rate are both
near their negative limit.

Set and step
------------

A commit takes two cycles, which the specification gives as T(c+2). In the commit cycle the offset
is normalized, and in the next cycle it is added to the time. The normalization combines a commit
step and a servo step of the same cycle. The commit's sub-second part lies in [0, S) and the servo's
offset within one second of zero, so their sum needs at most one carry or borrow. All candidates
are formed from the shadow, S and the servo offset, and the commit decision, which depends on the
written value, and the servo step strobe only select among them at the end. A commit step without
a servo step takes the shadow as it is, because a commit is refused unless the shadow nanoseconds
are below S. The result is held in the step register: the
shadow seconds, a 3-bit adjustment of −1, 0 or +1 second and a 46-bit sub-second part. The
adjustment is added to the seconds in the next cycle, so no incrementer follows the selection. The
register is cleared in every other cycle, so the counter adds zero when nothing is pending. A set
loads the shadow into the same register and the counter takes it in place of the sum, which also
makes a set win over a servo step of the same cycle.

The offset is normalized with S of the commit cycle. S cannot change before the step is applied,
because a commit occupies the register port and a ``TOD_SECOND`` write in a cycle with a servo step
is refused. The servo must keep its offset within one second of S. A simulation assertion
(``p_servo_step_range``) checks it.

The offset is captured in the commit cycle, so writes to the shadow after the commit never reach
the running time. The counter needs at most two carries only when the time before the step is
normalized. After you lower ``TOD_SECOND`` below T.ns, the counter carries once per cycle until the
nanoseconds are below S again, and a step in that time leaves them above S.

Slew
----

The remaining offset Q is a 64-bit signed register in 2^-32 ns. Each cycle the unit forms Q less the
rate and Q plus the rate, and the sign of the one toward zero tells whether this is the last amount.
The last amount is Q itself, so Q lands exactly on zero. ``o_irq_slew_done`` is raised in that
cycle, and ``mrl_tts_csr`` sets ``SLEW_DONE`` in the next, which is the first cycle in which
``SLEW_BUSY`` reads 0. A start with a zero offset raises it from the start cycle. ``TOD_SLEW_RATE``
can be written while a slew runs and takes effect in the next cycle.

PPS
---

An edge needs a carry without a pending set or step, ``ENABLE`` and a low pulse. The decision is
registered with the time, so ``o_pps`` comes from a flop. It is gated with ``i_rst_n`` to stay low
while the reset is asserted, as ``o_tod_valid`` is. The pulse counter is loaded with ``PPS_WIDTH``
at the edge, so a later write of the width applies to the next pulse only. ``PPS_COUNT`` and
``PPS_SKIPPED`` are incremented from registered flags in the cycle after the edge or the skipped
carry, which keeps the 32-bit incrementer away from the carry decision.

The residual and the seconds of the edge are taken from the candidate less S·2^32, which is the
selected time whenever an edge is allowed. This keeps the saturation test of the residual off the
path through the result multiplexer.

Registers
---------

``mrl_tts_tod`` decodes the full 12-bit address, so an address of another region would be refused
even if one reached it. The refusals of the specification are formed from the address, the written
value and the state of the current cycle, and a write or read side effect happens only when the
access is not refused. The tests of the written value alone (a zero increment or pulse width, S out
of range, an unknown commit or slew command) are made a cycle ahead from ``i_setup``, in every
cycle of the transfer, and registered, together with whether the slew command is a start. The access cycle adds the state
tests below from flops only, so the written value never reaches ``o_rsp.refused`` in that cycle.
``p_value_judged_ahead`` checks in every write that the registered results equal the tests of the
written value of the access cycle, and the ``tod_step`` proof holds the same assertion. The commit refusal compares the shadow nanoseconds with S and tests the slew
remainder. The slew start refusal compares twice the rate with the increment, which avoids
rounding of I/2. The ``TOD_SECOND`` refusal includes the servo step strobe of the same cycle.

An accepted ``TOD_SECOND`` write raises ``o_second_write`` in its cycle, with the written value on
``o_second_wdata``. The servo uses the pair to test a step one cycle ahead against the S of its
strobe cycle.

A read of ``TOD_NS`` copies T.sec and the 32-bit T.frac of the same cycle into holding registers.
A read of ``PPS_RESIDUAL`` copies the seconds of the latest edge. Both holding registers reset to 0.

Timing
------

The unit runs on ``i_clk`` at 125 MHz. Its longest internal paths are the three 64-bit candidate
sums and their selection into the time registers, and the slew amount through the addend sum and
its clamp. Three inputs start paths that end in this unit: the servo step offset, which runs
through the normalization adders into the step register, the servo rate into the addend, and the
written value, which reaches the step register only through the final selection. The servo step strobe also reaches the step
register only through the final selection. The step offset and the strobe come from flops of the
servo, and the written value and the ``TOD_SECOND`` write leave the unit again on
``o_second_wdata`` and ``o_second_write`` toward the servo's range test. Their margin depends on
how late the servo and ``mrl_tts_csr`` drive them. You can synthesize the unit alone with the core's configuration by
setting ``MRL_TTS_LIST`` to a file list of the package and the two modules and naming
``mrl_tts_tod`` as the top of ``scripts/synth.sh``. The constraints then give every input port
30% of the period, which is more than the core's own flops take.

Verification
------------

``make test-tts_tod`` builds a directed bench of ``mrl_tts_csr`` with ``mrl_tts_tod`` and three
stand-in regions. A model of the specification, written apart from the RTL, predicts the time of
day, the addend, the pulse, the residual, ``o_tod_valid``, ``INT_STATUS`` and every APB answer, and
the bench compares them in every cycle. It also checks in every cycle that S equals the value that
``o_second_write`` and ``o_second_wdata`` announced in the cycle before. The model applies a step in
the order the specification
gives (the carry, then the servo step, then the commit step), which is a different order from the
RTL.

============== ========================================================================
Test           Content
============== ========================================================================
``apb``        wait states, refusals of every kind with nothing changed, unused bits,
               write-only reads, forwarding to the other regions with one strobe each
``irq``        status set in the cycle after the event, clear, set and clear in one
               cycle, enable, pending and ``o_irq``
``reset``      reset in a read wait state, setup phase in reset, access after reset,
               reset values
``advance``    random increments, rates and servo rates, short seconds, the clamp at
               zero, a second length lowered below the nanoseconds
``set_step``   random sets, commit steps and servo steps, both in one cycle, steps that
               need two carries, the 48-bit second wrap, a ``TOD_SECOND`` write refused
               in a servo step cycle, refused commits
``slew``       refusals, random offsets and rates, rate changes and cancels, amounts equal
               to the rate, zero offset, saturation of ``TOD_SLEW_REMAIN``
``pps``        widths, skipped carries, a pulse that outlives its enable, sets, steps and
               slews around a boundary, saturated residuals
============== ========================================================================

PPS_SKIPPED saturation and the wrap of ``PPS_COUNT`` are not tested, because they need 65,535 and
2^32 seconds.

``formal/tts/tod_step.sby`` proves by k-induction with SymbiYosys (depth 4, bitwuzla) that the time
two cycles after a commit or servo step is the formula of the specification, that the time after
every other cycle is the plain advance, so the shadow cannot change the time without a commit, and
that the time never decreases except by a set, a step with a negative part or the wrap of the 48-bit
second count. The formula is written in the proof as one sum normalized with up to four carries,
and it is checked whenever the time before the step is normalized. The job also proves that the
slew remainder and the addend follow their formulas, that no slew amount exceeds the rate, that the
settings stay inside their accepted ranges, that S is unchanged in the cycle after a servo step,
that S changes only as ``o_second_write`` and ``o_second_wdata`` announce, that an accepted commit
step has its shadow nanoseconds below S, and that a normalized time stays normalized while S is
unchanged. Its environment
(``formal/tts/mrl_tts_tod_env.sv``) drives the register port as ``mrl_tts_csr`` does and keeps servo
steps within one second.

The proof is split in two, because a solver that must also prove the carry-save adders equal to
plain sums does not decide the step property in reasonable time. ``formal/tts/tod_sums.sby``
(``FORMAL_SUMS_ONLY``) proves that every carry-save sum of the unit equals the plain sum it replaces,
for any state and input. ``formal/tts/tod_step.sby`` (``FORMAL_SUMS_PROVEN``) then takes that
equality as an assumption. The defines change only the formal checks, never the logic.
``formal/tts/tod_step_reach.sby`` shows that a set, a step that needs two carries, a commit step with
a servo step in the same cycle and a backward step are reachable, each within 4 steps of reset. The
three jobs run in ``make formal``.

Assertions
----------

=============================== =================================================================
Property                        Meaning
=============================== =================================================================
``p_time_formula``              the time follows the advance, set and step formulas
``p_time_forward``              the time never decreases outside a set, a negative step or a wrap
``p_time_normal``               a normalized time stays normalized while S is unchanged
``p_slew_model``                the slew remainder follows its formula
``p_addend_model``              the addend follows its formula with the clamp at zero
``p_jump_clear``                the step register is zero when nothing is pending
``p_servo_step_range``          a servo step lies within one second (input check)
``p_value_judged_ahead``        the value refusal registered a cycle ahead equals the test of
                                the written value in the completing cycle
``p_pps_width``                 an edge loads the pulse counter with the width
``p_edge_only_when_low``        an edge only follows a low pulse
``p_settings_in_range``         S, the increment and the width stay in their accepted ranges
``p_one_access``                the register port never reads and writes at once
``p_commit_blocked_by_slew``    no set or step is accepted while a slew runs
``p_second_kept_under_step``    S does not change in the cycle after a servo step
``p_second_announced``          S takes exactly the write announced in the cycle before
``p_commit_step_normal``        an accepted commit step has its shadow nanoseconds below S
=============================== =================================================================
