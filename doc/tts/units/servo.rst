Servo
=====

``mrl_tts_servo`` closes the proportional-integral loop of the time-transfer core. It takes an
update from the selected source, forms the error, runs the filter and loads the actuator, and it
keeps the loop state, the lock detector, holdover and the servo registers (0x300 to 0x3FF). The
arithmetic, the states and the register map are given in the Servo section of the Time-transfer and
servo core interface specification. This section describes how the unit carries them out and gives
the latency that the specification leaves to it.

Every update runs the same fixed program of 18 steps on one 50-bit adder, one shifter and one
two-stage multiplier, which the proportional and integral products share. The program keeps its
intermediate values in scratch registers and changes no loop state until its last step, so an
update that is dropped part of the way leaves no trace.

Files
-----

============================= ===================================================================
File                          Contents
============================= ===================================================================
``mrl_tts_servo.sv``          Register region, timeouts and faults, update acceptance, states,
                              lock and resume counts, committed loop state, actuator and interrupt
                              registers
``mrl_tts_servo_filter.sv``   Step register, adder and its operand select, shifter, clamp
                              comparators and scratch registers of one update
``mrl_tts_servo_mult.sv``     Two-stage 16 × 32 signed multiplier
============================= ===================================================================

Ports
-----

The port list is the one that ``mrl_tts`` connects.

========================= ===== ===== ================================================================
Port                      Dir   Width Description
========================= ===== ===== ================================================================
``i_clk``, ``i_rst_n``    in    1     Core clock and reset
``i_reg``                 in    46    Register request of the servo region
``o_rsp``                 out   33    Answer in the same cycle, refusal and read data
``i_dmtd_valid``          in    1     A DDMTD result is on ``i_dmtd_result``
``i_dmtd_result``         in    129   The result, of which the servo uses ``average_valid`` and
                                      ``average``
``i_dmtd_lost``           in    1     Synchronized lost level
``i_dmtd_mismatch``       in    1     Synchronized helper-ratio mismatch level
``i_pulse_valid``         in    1     A pulse stamp is on ``i_pulse_stamp``
``i_pulse_stamp``         in    94    The stamp, of which the servo uses ``ns`` and ``frac``
``i_second``              in    30    Second length S
``i_second_write``        in    1     A ``TOD_SECOND`` write is accepted, so S takes
                                      ``i_second_wdata`` in the next cycle
``i_second_wdata``        in    30    The written second length
``o_step_valid``          out   1     One-cycle strobe of a time-of-day step
``o_step_offset``         out   48    Offset of the latest step in 2^-16 ns
``o_rate``                out   32    Servo output, the rate Rs in 2^-32 ns per cycle
``o_rate_enable``         out   1     The rate actuator is selected and the state is not IDLE
``o_dco_word``            out   24    Output saturated to 24 bits, loaded in the DCO actuator mode
``o_dco_valid``           out   1     One-cycle strobe when ``o_dco_word`` is loaded
``o_irq_*``               out   1     One-cycle interrupt events (state, lock gained and lost,
                                      holdover entered and left, pulse missing, step)
========================= ===== ===== ================================================================

Updates
-------

An update is a DDMTD result with ``average_valid`` set, a pulse stamp, or an accepted write of
``SERVO_FW_ERROR_HI``, and only updates of the selected source count. The strobe of a DDMTD result
or a pulse stamp is its valid cycle, and the strobe of a firmware error is the cycle after its
write. The unit takes an update in the cycle of its strobe (cycle c) when the state is not IDLE, no
update is in flight, no stop is pending and neither a fault of the selected source nor ``HOLD`` is
present. It latches the measurement (the DDMTD average, the stamp's nanoseconds and fraction, or the
firmware error from ``SERVO_FW_ERROR_HI`` and ``SERVO_FW_ERROR_LO``) and starts the program. The
program ends with the commit in cycle c + 18, and the new output is on ``o_dco_word``, ``o_rate``
and in ``SERVO_OUT`` in cycle c + 19. The step strobe and the interrupt events of the update come in
the same cycle.

======================= ==========================================================================
Item                    Value
======================= ==========================================================================
Latency                 19 cycles from the strobe cycle c to the output in cycle c + 19
Update in flight        cycles c + 1 to c + 18
Next update taken       from cycle c + 19
======================= ==========================================================================

An update that arrives while another is in flight is dropped. A write of ``SERVO_FW_ERROR_HI`` is
refused from the cycle after an accepted one until the update that it made has been committed.
Updates arrive at most once in 1,024 cycles in normal operation, so neither happens then. An update
in flight is dropped whole when a stop is made, when a fault of the selected source or ``HOLD`` is
present in any cycle up to and including its commit cycle, or when the state changes for any other
reason. In HOLDOVER the same events also clear the count of good updates.

The program reads the settings in the steps below. If you change a filter setting while an update
is in flight, that update sees the old value in the steps before the change and the new one after
it, so change the settings between updates.

Program
-------

Cycle c + n runs step n. The DDMTD steps form the slewed target. For a pulse the error is ready
after step 2 and for firmware after step 1, and the remaining error steps wait, so every source
takes the same 18 steps.

===== ============================================================ ===================================
Step  Adder                                                        Other work
===== ============================================================ ===================================
1     Goal ``SERVO_SETPOINT`` + K·2^16, or U − ``SERVO_SETPOINT``
      when the update aligns, or x − S·2^15 for a pulse
2     goal − G, or K = ((U − setpoint) >> 16) + bit 15 when it
      aligns, or e = S·2^16 − x or −x for a pulse
3     (goal − G) ∓ ``SERVO_SETPOINT_SLEW``, sign gives the slew     Sign of goal − G kept
      test
4     G ± ``SERVO_SETPOINT_SLEW``                                  New G chosen (U when aligning)
5     e = G − U                                                    DDMTD error kept
6     −e                                                           \|e\| and e_s kept
7     ``SERVO_STEP_THRESHOLD`` − \|e\|                               K_p·e_s issued
8     ``SERVO_LOCK_THRESHOLD`` − \|e\|                               K_i·e_s issued
9     ``SERVO_UNLOCK_THRESHOLD`` − \|e\|                             Proportional product >> s_p
10    \|e\| − S·2^16                                                 Integral product >> s_i
11    J' = J + (K_i·e_s >> s_i)
12    −``SERVO_INT_LIMIT``·2^16                                    J' limited
13    y = P + (J' >> 16)
14    −``SERVO_OUT_LIMIT``                                         y limited to the output
15    y_out·2^16 − H
16                                                                 Difference >> ``AVERAGE``
17    H' = H + difference
18                                                                 Commit
===== ============================================================ ===================================

The adder is 50 bits wide, which holds every sum of the program exactly before it is limited or
wrapped. A subtraction adds the inverted operand with a carry in. Each test reads only the sign of a
sum, so no test needs a zero detector (the slew test, for example, adds the inverted slew without
the carry, which gives goal − G − slew − 1 and tests goal − G ≤ slew). The goal, G and e keep the
low 48 bits of their sums, which is the modulo 2^48 rule of the specification.

The limits in steps 12 and 14 are each tested by two comparators that read the registered sum, one
against the limit and one against its negative, while the adder forms the negative limit that is
selected when the value is below it. The multiplier splits e_s into four bytes, multiplies each by
the gain in its first stage (only the top byte is signed) and adds the four shifted parts in the
second. The shifter is placed after the product register and before the scratch registers, so no
step holds a shift and an addition together. The step register has one bit per step, so the
operand selects come straight from flops, and the carry in enters the adder below its lowest bit,
so every step uses the same carry chain.

The goal register holds \|e\| after step 6, and the measurement register holds the proportional term
after step 9, because their uses never overlap.

Commit
------

In the commit cycle the unit decides the step, the filter result and the next state, and loads
the committed state.

============== ====================================================================================
State          Commit
============== ====================================================================================
TRACK, LOCKED  In the pulse and firmware modes with ``STEP`` set and the step unused, an error over
               the threshold makes a step when \|e\| < S·2^16 and sets ``STEP_RANGE`` otherwise.
               The step strobe tests the range again (see States).
               Without a step the output, J (unless the output was limited) and, in LOCKED, H are
               loaded. The lock count advances or clears, and the state moves to LOCKED or TRACK.
HOLDOVER       The good count advances, or the state returns to TRACK with J = H and the target
               alignment set when it reaches R.
every state    ``SERVO_ERROR`` takes e_s, ``SERVO_UPDATES`` counts the commit, and a DDMTD update stores G and,
               when it aligned, K.
============== ====================================================================================

States
------

The write data of an access comes straight from the APB, so it reaches only the registers, the
refusal and the answer. The unit acts on a write of ``SERVO_CTRL``, ``SERVO_PRESET`` or
``SERVO_FW_ERROR_HI`` in the cycle after it. A write of ``RUN`` = 1 while ``RUN`` is 0 makes the
start in that cycle, and a write of ``RUN`` = 0 the stop, so a write in cycle w changes the state in
cycle w + 2.

The next state is chosen in this order: a stop enters IDLE, a start enters TRACK, a fault of the
selected source or ``HOLD`` moves TRACK or LOCKED to HOLDOVER, and only then does a commit move the
state. A fault or ``HOLD`` present in cycle d therefore shows as HOLDOVER in cycle d + 1, and a
write of ``HOLD`` in cycle w shows in cycle w + 2.

In IDLE the output register, J and H are loaded from ``SERVO_PRESET`` in every cycle, so a write of
``SERVO_PRESET`` in cycle w shows on the output in cycle w + 2, as does a load of ``o_dco_word``
after a write of ``SERVO_CTRL``. The start loads the output too, so a start that selects the DCO
actuator puts ``SERVO_PRESET`` on ``o_dco_word`` in cycle w + 2, with the state. On the entry into HOLDOVER the output is loaded with
H >> 16. The resume keeps the output, which equals J >> 16 after J = H.

Each timeout is a 32-bit count of the cycles since its source's last event (the strobe of a firmware
error), the start or the end of reset, saturating at 2^32 − 1. The count is 1 in the cycle after an
event and in the first cycle after reset. A timeout fault is the count at or above the timeout
register in a cycle without an event, so a timeout of T cycles raises its fault in cycle c0 + T
after an event in cycle c0. ``o_irq_pulse_missing`` is high in the first cycle of the pulse fault,
which comes once per gap. It compares the fault with its value in the cycle before, as the DDMTD's
lost event does. The faults of all three sources are computed in every state and shown in
``SERVO_STATE``, and only the selected one reaches the state machine.

The state events, ``o_step_valid`` and ``o_dco_valid`` come from registers, so each is high in the
first cycle of the state or output that it reports, and ``INT_STATUS`` is set in the cycle after.
``o_dco_valid`` is also held low while ``i_rst_n`` is low, because its register would otherwise keep
a load for the first reset cycle.

The step strobe register is loaded by the commit, and ``o_step_valid`` and ``o_irq_step`` show it
only when \|D\| < S·2^16 with the S of the strobe cycle. S can change only by a ``TOD_SECOND``
write accepted in the cycle before, so the commit makes the test one cycle early. It compares
\|e\| >> 16 (\|e\| from the goal register) with ``i_second`` and with ``i_second_wdata``, lets
``i_second_write`` choose between the two results, and loads the result into a flop beside D. The
strobe is then the AND of two flops, and the time of day can start its normalization of D at the
clock edge. The assertion ``a_step_fits_early`` checks in every strobe cycle that the registered
result equals the test of D against ``i_second``. A step that fails the test is dropped and sets
``STEP_RANGE`` in the next cycle. The commit has then taken the update as a step, so the output, J
and H keep their values. ``TOD_SECOND`` written while the program runs is the only way to fail
this test, because the program itself tests the range in step 10.

Registers
---------

The region decodes the word address and answers in the cycle of the access. A write is refused,
and changes nothing, in these cases.

========================= =========================================================================
Register                  Refused write
========================= =========================================================================
unmapped, 0x35C to 0x3FC  every access, read or write
``SERVO_STATE`` and the   every write
results from 0x348
``SERVO_CTRL``            ``SOURCE`` = 3, or a change of ``SOURCE`` or ``ACTUATOR`` when ``RUN`` is 1
                          or the state is not IDLE, whatever the written value of ``RUN``
``SERVO_COUNTS``          ``LOCK`` or ``RESUME`` of 0
``SERVO_FW_ERROR_HI``     ``SOURCE`` is not firmware, or an update is in flight or about to start
========================= =========================================================================

The tests of the written value alone (``SOURCE`` of 3 and the two counts) are made a cycle ahead,
in every cycle of the transfer, and registered, and so is the compare of the written ``SOURCE`` and
``ACTUATOR`` with the held ones. That compare uses the values of the completing cycle, which are the
held ones or, when ``i_rst_n`` is low, the reset values, because no write completes in the cycle
before another write completes. ``RUN``, the state and the firmware conditions are judged in the
completing cycle from flops. ``a_value_judged_ahead`` checks in every write that the registered
results equal the tests of the written value of the completing cycle.

Assertions
----------

================================ ====================================================================
Assertion                        Checks
================================ ====================================================================
``a_start_idle``                 an update starts only when none is in flight
``a_one_step``                   at most one step bit is set
``a_step_advance``               the program advances one step a cycle until its commit or a drop
``a_product_in_time``            each product arrives in the step that shifts it
``a_integ_limit``                J' after its limit step is within ``SERVO_INT_LIMIT``
``a_out_limit``                  the output after its limit step is within ``SERVO_OUT_LIMIT``
``a_latency`` (multiplier)       a product arrives two cycles after its operands
``a_value_judged_ahead``         the refusals registered a cycle ahead equal those of the
                                 written value in the completing cycle
``a_refused_changes_nothing``    a refused write leaves the control and counts unchanged
``a_mode_through_idle``          source and actuator are stable outside IDLE
``a_run_matches_state``          ``RUN`` reads 1 exactly when the state is not IDLE, except in the
                                 cycle of a start or a stop
``a_idle_leads_to_track``        IDLE is left only for TRACK
``a_lock_from_track``            LOCKED is entered only from TRACK by a commit
``a_resume_from_commit``         HOLDOVER returns to TRACK only by a commit of the R-th good update
``a_accept_when_free``           an update is taken only when none is in flight and the servo runs
``a_commit_running``             no commit in IDLE
``a_dco_only_in_dco_mode``       ``o_dco_valid`` only with the DCO actuator
``a_step_once_per_start``        a step only in a time mode and only once per start
``a_step_fits_early``            the range result registered at the commit equals the test of D
                                 against the S of the strobe cycle
``a_magnitude`` (filter)         \|e\| from the goal register equals the magnitude of e at the commit
``a_holdover_output``            the output equals H >> 16 throughout HOLDOVER
================================ ====================================================================

Testbench
---------

The unit bench in ``dv/tts_servo`` drives the servo's own ports: DDMTD results, pulse stamps and
register accesses, including the firmware error writes. It drives the register port as the APB slave
does, with the setup phase on ``i_setup`` in the cycle before each access and an idle cycle after
it, so every access takes three cycles. ``make test-tts_servo`` runs its tests,
each in its own simulation, and prints one result line per test. A fixed-point model, written from
the specification and the timing above, predicts the register answer in every cycle and every
output after every cycle, and the bench compares them in every test. ``o_dco_valid`` and
``o_irq_pulse_missing`` depend on the inputs of their own cycle, so the bench compares them, with
``o_step_valid`` and ``o_irq_step``, within each cycle, after it drives the inputs. A test that sets
S sets the value of the next cycle, and the bench drives ``i_second_write`` and ``i_second_wdata``
in the cycle before the change, as the time of day does (``i_second_wdata`` is 0 in other cycles). A
plant closes the loop: an
oscillator whose phase (2^-16 cycle) or time error (2^-16 ns) integrates its frequency offset and
the DCO word or the rate every cycle, measured by rounding toward minus infinity.

The response tests also run the same PI filter in real arithmetic, with the gains as real numbers
(K_p·2^-s_p and K_i·2^-(s_i+16)), over the same plant and latency, and compare the error of every
update. The tolerance is computed by the test before it runs the loop, from the impulse responses of
the real loop: twice the sum of the error's response to a unit measurement step (rounding of the
measurement and of the first alignment), plus twice the response to a unit output error (the
rounding of P and of J >> 16), plus 2^-16 of the response to a unit integrator error. The settling
point (the first update after which \|e\| stays within 2% of the step) must lie between those of the
real loop with the band widened and narrowed by the tolerance.

=================== ================================================================================
Test                Checks
=================== ================================================================================
registers           reset values, read-back of every writable register, every refusal
exact_dmtd          random traffic in the DDMTD mode on a closed loop: updates, drops, other sources,
                    lost and mismatch levels, ``HOLD``, stops and starts, refused mode changes,
                    setpoint writes, core resets, random settings and both actuators
exact_pulse         the same in the pulse mode, with steps, and with one update in 50 replaced by a
                    random error up to 2^40
exact_firmware      the same in the firmware mode, with errors up to 2^46
response_dmtd       pull-in from 2 ppm and a setpoint step of 2^14 slewed at 1,024 per update,
                    against the real loop (DCO actuator, 1,030 cycles between updates)
response_rate       a firmware loop on the rate actuator from 20 ns and 1 ppm, and a 10 ns time step,
                    against the real loop
latency             output 19 cycles after the strobe for each source, drops in flight, and refused
                    firmware writes up to the end of the update
clamps              output and integrator limits, anti-windup, DCO word and error saturation
step                the one-time step, its threshold, ``STEP_RANGE``, a start that clears them, no step
                    in HOLDOVER or in the DDMTD mode, and a step dropped because S was shortened
                    to \|D\| in its strobe cycle
lock                declare after L in a row with \|e\| = threshold, hold between the thresholds, lose
                    above the unlock threshold, H after each update in LOCKED
holdover            entry on each fault of the selected source (lost, mismatch, DDMTD timeout, pulse
                    timeout, firmware timeout, ``HOLD``) in its exact cycle, the held output, a broken
                    run of good updates, exit after R with J = H, target alignment after the resume
holdover_other      no entry on faults of the sources that are not selected, shown in
                    ``SERVO_STATE``, in each mode
mode_change         source and actuator changes refused outside IDLE and taken in IDLE, and a start
                    that selects the DCO actuator loading ``SERVO_PRESET`` onto ``o_dco_word``
timeouts            exact fault cycles, ``PULSE_MISSING`` in the first fault cycle and once per gap, a
                    pulse in its timeout's cycle
reset_mid_update    a core reset in every cycle of an update, an access in the first cycle after, and
                    a reset in the cycle of a DCO load
error_forms         the half-second fold of pulses, the firmware sign, alignment rounding, the 2^48
                    wrap of the target and the setpoint slew
cancel              a one-cycle fault in every step of an update in flight, and hold and stop in
                    every step from the second, the first that a register write can reach
=================== ================================================================================

In the exact tests updates come 19 to 400 cycles apart, with one in 33 closer than that, so that
the bench covers many updates and drops in a short run. The bench does not write a filter setting
while an update is in flight, because the model applies the settings to a whole update.
