Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported faults they could show. A second reading of the
plan against the requirements added the cases in the second table. The tables keep each failing case,
its severity, the fix, and the test or run that covers it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A channel set idle and handed a new PRN while the loop engine still held the old run's dump
       received the old run's rates, data bit and bit-sync histogram.
     - high
     - Every channel carries a run tag that changes on idle and on start. Dumps carry it, every update
       and command back carries it, and the lane drops stale ones. Idle clears the mailbox and the loop
       state of that channel only, and wins over any other command in the same frame.
     - ``top.restart``, ``corr.restart``, ``loop.idle_restart``, ``ffe.idle_cancel``
   * - Rate updates landed after a queue-dependent delay, so NCO phases at an epoch depended on other
       channels and no model could predict them in closed loop.
     - high
     - An update computed from the dump that ends at sample s is applied at sample s + 1,024, and an
       assertion checks that it is ready in time.
     - ``top.measure`` (second half in closed loop), ``loop.service_bound``
   * - A second epoch or a flush a few samples after the first overwrote the latch bank while its record
       was still being copied, mixing two epochs in one record.
     - high
     - The bank stays busy until its record is in the FIFO. An epoch during busy is dropped whole and
       counted, and a flush acts only between records.
     - ``top.epoch_spacing``, ``top.firmware_restart``, formal jobs ``mrl_corr`` and ``meas_records``
   * - After an abort, a PRN that had no refinement or cross-correlation check could be handed over and
       tracked 500 Hz off, and a long search waited over half a second for its cell boundary.
     - high
     - Abort stops at the next block boundary. Unfinished entries are marked unrefined and a handover
       refuses them.
     - ``acq.abort``, ``ffe.refusals``
   * - A channel moved to a 20 ms profile in mid-bit kept making 1 ms dumps that the loop filtered with
       20 ms constants, which gave false loss of lock.
     - high
     - The lane takes a new profile at the bit edge, each dump carries its profile and length, and the
       engine restarts the FLL pair and lock windows on a change. Profiles commit from a shadow.
     - ``loop.profile_change``, ``corr.bit_sync_full``, ``e2e.reconfigure``
   * - A PPS offset written as two words straddled the guard and used a torn value, and a large negative
       offset with a wide pulse swallowed an edge.
     - high
     - Period and offset commit on the high-word write with the guard judged at the commit, and an offset
       that crowds the previous edge is refused.
     - ``top.pps``, formal job ``pps_schedule``
   * - The 40 ms cold-search budget holds only at one non-coherent sum. The 1 ms x 10 detection setting
       takes about 190 ms on a single-path transform.
     - high
     - The 40 ms target is measured in the stated setting (32 PRNs x 21 bins at 1 ms, N = 1), and the
       1 ms x 10 time is reported beside it.
     - ``acq.cold_timing`` (35.59 ms), ``acq.search_time_10`` in ``make test-acq-stats`` (338.3 ms)
   * - Handover at 42 dB-Hz missed 20 Hz for 95% of trials because refinement left residuals near the
       flip decision and noisy differences were flipped.
     - high
     - Refinement cells at +-0.2 and +-0.4 step, the flip test against the median of the four
       differences, and least-squares weights 2, 3, 3, 2.
     - ``ffe.handover_rate`` (fails, see the known issues), ``ffe.bit_edge``, ``ffe.residual_200``
   * - A level threshold could not tell a real satellite 20 dB down from the cross-correlation of a strong
       one.
     - high
     - The leak is predicted by correlating a clean replica of the strong PRN with the weak PRN's code,
       and the candidate is demoted only when code phase and level match the prediction.
     - ``acq.strong_xcorr``, ``acq.strong_with_weak``, ``acq.strong_xcorr_1ms``,
       ``acq.cold_timing_check``, and ``acq.strong_with_weak_1ms`` (fails in the model too, see the
       known issues)
   * - The 128-entry FFT delay line named a dual-port macro that does not exist.
     - medium
     - A 256 x 32 dual-port macro with 128 entries used.
     - ``fft.n2048_random`` and the other 2,048-point FFT tests, ``make synth`` macro list
   * - Pre-shifting a block to full scale let a 45 degree twiddle overflow the fixed stage scaling.
     - medium
     - The pre-shift leaves one guard bit below full scale.
     - ``fft.n16_phase45``, ``fft.n32_phase45``, ``fft.n64_phase45``, ``fft.n2048_phase45``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With exactly 16 samples per chip and near-zero Doppler, every chip is sampled at the same phases,
       so at 0.1 chip spacing the early, prompt and late replicas do not change while the code NCO moves
       by up to 0.0375 chip, and the code loop cannot see the error.
     - high
     - Each replica value is the average of the code over one sample step centred on its phase, so the
       sample that spans a chip boundary is weighted by the NCO fraction and the sums change with code
       phase in steps of 1/1,024 chip.
     - ``corr.sweep``
   * - A PPS offset committed late in a period could move the next target into the past, so the edge
       stopped or fired late.
     - high
     - At each commit the new target is also compared with the current time plus the guard. When it is
       not later, the scheduled edge is kept and the change applies from the following edge.
     - ``top.pps``, formal job ``pps_schedule``
   * - With 5 or 10 ms coherent time the response between Doppler bins falls by up to 15 dB or to zero,
       and refinement only helps PRNs that were already detected.
     - high
     - When the bin step is wider than 1/(2T), every bin is searched as sub-bins at most 1/(2T) apart, and refinement works around the best sub-bin.
     - ``acq.blind_zone``, ``acq.between_bins``
   * - After a long-integration search the stored code phases are tens of seconds old, too old for
       handover and for the leakage prediction.
     - high
     - After a long search the engine measures each detected PRN again on a fresh capture, and that code phase is the one stored for handover.
     - ``acq.long_integration``, ``acq.long_refine`` in ``make test-acq-stats``
   * - A dump in service when its channel goes idle could write histogram, filter or lock state into the
       next run, because only the lane checked the run tag.
     - high
     - The loop engine compares the dump's tag with the channel's tag at every state write, status update
       and data-bit push, and discards the write on a mismatch.
     - ``loop.idle_restart``, ``top.restart``
   * - The 20 Hz handover budget assumed a prompt correlator on the peak, but the acquisition code phase
       is only known to a 2.048 Msps sample, which lowers the pass rate below 95% at 42 dB-Hz.
     - high
     - The result entry keeps the power one sample before and after the peak, and the handover interpolates the code phase to a fraction of a sample from the three values.
     - ``ffe.handover_rate`` (fails, see the known issues), ``e2e.cold_start``

Design reviews of later work
----------------------------

The RTL, the unit benches and the proofs raised further cases once the units were built. Each was
fixed at its cause unless the last column says it is open.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the result table in one RAM read port, the register port and the handover port could
       move to different PRNs in the same cycle, and only one of them can read.
     - low
     - The register port reads first, and the handover port shares its read when the PRN is the
       same or reads in the next cycle. Both PRNs come from register writes, so at the top level
       they never move together.
     - ``acq.result_ports``
   * - The cross-correlation check compared a peeked entry straight from the result RAM, whose
       5.3 ns clock-to-output left the path 0.399 ns short after buffering.
     - medium
     - The peek is registered after the RAM and shown two cycles after it is named. The check and
       the decision stage wait for it.
     - ``make synth-acq``, every ``acq`` test with exact entries
   * - The handover port of the result table passed the RAM output through a multiplexer into the
       request check, the refusal on ``o_pslverr`` and the start engine's code phase. After the
       macro's 5.2 ns clock-to-output the full design failed setup by up to 2.196 ns after buffering
       (``make synth``).
     - high
     - The handover port shows its entry from a register only, two cycles after its PRN changes,
       and ``o_ffe_result_fresh`` marks it. A ``HO_REQUEST`` write that comes before that takes one
       wait state and is judged on the new entry.
     - ``acq.result_ports``, ``top.handover_cmd_refusal``, ``e2e.cold_start``, ``make synth``
   * - With the handover's working sums in one single-port RAM, a start write, the three reads of
       a dump and the write-back of a kept commit could want the port in the same cycle, and a dump
       could read a channel whose start word was not yet written.
     - medium
     - The write-back goes first, in the three cycles after the commit, and ends before the next
       service reaches its reads. A start waits for a free cycle, at most six. A run's first dump
       comes at least 1 ms after its start, and assertions check that the write-back never meets
       a read and that no read meets a pending start of its channel.
     - every ``ffe`` test, with the unit's ports cycle for cycle as before the change
   * - An abort during a long integration left the next capture armed up to 11 ms ahead, and a
       search started at once waited for that capture to start and finish.
     - medium
     - An abort in a capture wait raises a snapshot cancel, which releases a capture that is still
       armed and wins over its start strobe in the same cycle.
     - ``acq.snap_cancel``
   * - A latch release that arrived before the latch bank was complete freed a half-written bank.
     - high
     - The release is ignored until every channel has latched, with an assertion.
     - formal job ``mrl_corr``
   * - A PPS commit whose change took the target below zero passed an unsigned compare, so the target
       wrapped and the PPS stopped.
     - high
     - The margin test is signed.
     - formal job ``pps_schedule``, ``top.pps``
   * - A period commit with a positive offset pending was checked only as period plus offset, so a
       period below width plus guard crowded the edge after next.
     - medium
     - The period is also checked alone.
     - formal job ``pps_schedule``
   * - A commit that started in the cycle before an edge read the old target.
     - medium
     - The commit is judged on the state of its completing cycle. When the comparator fires in the
       second access cycle, the target staged in the first access cycle is used.
     - ``top.pps``, formal jobs ``pps_stage_target`` and ``pps_commit_decision``
   * - A firmware command and a handover start for the same channel in one cycle lost the handover
       start.
     - medium
     - Firmware commands other than idle are refused while a handover runs on that channel.
     - ``top.handover_cmd_refusal``, ``e2e.reconfigure``
   * - ``i_event`` held high across reset would have been stamped at cycle -1.
     - low
     - The synchronizer's second flop and the previous-value flop reset to one, and the previous-value
       flop is held at one in the first cycle after reset, because the synchronizer's first flop is
       not reset.
     - ``top.events``, ``top.event_reset``
   * - The handover's start epoch followed the plan's half-sample resampler offset and started the
       channel 0.47 sample early on average.
     - medium
     - The code phase maps to input samples as 1023/128 times the output index, with no offset.
     - ``ffe.code_wrap``, ``e2e.cold_start``
   * - A snapshot several seconds old could make the handover's period estimate overshoot by a whole
       code period.
     - medium
     - A result older than 2^26 samples is refused as stale.
     - ``ffe.refusals``
   * - The slow-corner clock-to-output of the 1,024-word and larger SRAM macros (7.3 to 9 ns) left no
       time for logic after them.
     - medium
     - The FFT delay lines register the RAM output before any logic, and ``mrl_fe`` registers the
       snapshot read data before it leaves the unit.
     - ``make synth``, ``make synth-unit UNIT=mrl_fe``
   * - An INIT_COMMIT written a few cycles after its START was tagged with the old run, so the new run
       started its loops from a zero carrier step.
     - high
     - A START in track mode queues the loop's starting rates itself, tagged with the run it creates. INIT_COMMIT is refused while the channel's command slot is busy.
     - ``top.init_start``, ``top.init_commit_busy``
   * - Re-enabling the PPS while a pulse was high merged the new edge into it, so an edge was reported
       that never rose on ``o_pps``.
     - medium
     - An enable or an immediate commit that would put the new edge inside a pulse still high is refused.
     - ``top.pps_reenable``, formal job ``pps_schedule``
   * - A 64-bit counter read whose low word carried into the high word between the ``_LO`` and
       ``_HI`` reads had never been run, because no counter can be preloaded and 2^32 cycles is out
       of reach in simulation. A torn pair would have gone unseen.
     - medium
     - None needed in the RTL, because the ``_LO`` read copies the high word in the same cycle. The
       bench now deposits a value a few counts below the carry from outside the product and reads
       pairs across it.
     - ``top.counter_carry``, ``top.hold_reset``
   * - With the APB read data registered, a block that stayed selected in the extra wait cycle
       would have seen one read twice and popped a FIFO twice or reloaded a holding register.
     - high
     - ``mrl_csr`` drops the block's select in the cycle in which it holds the read data.
     - ``top.counter_carry``, ``top.events``, ``top.measure``
   * - A reduced synthesis of the register block and the time unit showed the PPS commit refusal
       failing at ``o_pslverr`` by 0.250 ns after buffering. The refusal added the period, the offset
       and the change in the completing cycle and then compared the sum.
     - medium
     - The sums are formed in the first access cycle with the offset that follows it and registered,
       and an assertion checks them in the completing cycle. The path now has 1.092 ns of slack,
       still under the 10% margin.
     - formal job ``pps_schedule``, ``top.pps``, the register read path run in Synthesis and timing
   * - The full synthesis missed 81.84 MHz by 0.266 ns at ``o_pslverr``. In
       ``make synth-unit UNIT=mrl_time`` on the same sources the failing path ran from the horizon
       register through the pulse end sum of the enable refusal to ``o_reg_error`` (−0.505 ns after
       buffering), and the commit refusal was still decided in its completing cycle.
     - high
     - A commit takes two wait states. Its decision is taken in the second access cycle and
       registered, and the enable refusal is judged one cycle ahead and registered, so both leave
       flops.
     - ``make synth``, ``make synth-unit UNIT=mrl_time``, ``top.reg_pps_commit_wait``, ``top.pps``,
       formal jobs ``pps_commit_decision``, ``pps_enable_check`` and ``pps_schedule``
   * - Sub-bins double the cells of the cold search at 1 ms and 1 kHz steps.
     - medium
     - None needed so far. The measured cold search takes 35.59 ms. With every PRN detected and the
       cross-correlation check on, it may pass 40 ms, which is listed in the known issues.
     - ``acq.cold_timing``
   * - A channel whose phase lock or power ratio sat at its threshold changed its lock flag at almost
       every window and raised a loss-of-lock interrupt each time, because each detector had one
       threshold.
     - medium
     - Each detector has a declare and a lose threshold (``LOSE_CONFIG``). A flag that is set is
       judged against the lose threshold, so window sums between the two thresholds change it at
       most once.
     - ``loop.lock_hysteresis``, ``loop.random``
   * - The dump that decided bit sync sent ``UPD_ALIGN`` in place of its ``UPD_RATES``, so the
       channel ran one more dump on the rates of the dump before.
     - low
     - Every track dump sends its rate update. The deciding dump sends the alignment in the next
       cycle for the same sample, into the channel's separate alignment slot.
     - ``loop.bitsync``, ``loop.random``
   * - With the loop state in a single-port RAM written back after the commit, a status read of a
       channel during its write-back would return a mix of old and new words.
     - medium
     - A status read of the channel being written back takes its word from the engine's state
       register. Reads take the RAM before the engine, with a fixed latency of one cycle.
     - ``make test-loop`` (every answer checked against the model, half of the reads aimed at the
       channel in service)
   * - A weak handover's ``CMD_IDLE`` carried no run tag. When its commit fell in the strobe cycle that
       applied a firmware idle, the channel took it as current, and it won over the firmware start of
       a new run sent in the same cycle, so the new run never started. In the correlator alone, an
       old idle that arrived after a restart stopped the new run.
     - high
     - The command type carries a tag and a valid bit. The handover tags its idle with the run it
       ends, and the channel drops a tagged command whose tag differs from its tag after the slot.
     - ``corr.stale_idle``, ``ffe.restart_weak`` (both fail on the untagged design)
   * - The handover power threshold reset to 0, which turned the weak-signal test off, so the handover
       of a false detection would pass and switch a channel to track on noise.
     - medium
     - The threshold resets to 0x50000, a quarter of the mean prompt power expected at 42 dB-Hz. The
       derivation is in the ``HO_POWER_THRESHOLD`` section of the handover registers.
     - ``ffe.reset_threshold``
   * - One resampler output in 128 sums 7 inputs instead of 8, so its amplitude is 1/8 lower than that
       of the others and it enters the correlation with less weight.
     - low
     - None needed. The short output also holds 7/8 of the noise power, so unit weight is already the
       matched weight, and scaling it by 8/7 would not gain. The specification budgets its cost at
       0.01 dB against that scaling, and the measured worst case is 0.0017 dB.
     - ``fe.resampler_loss``
   * - At T = 10 ms the check put the leak of PRN 2 into PRN 14 at code phase 900 and the observed
       leak lay at 1,307. The leak of two 1 ms codes lies on lines 1 kHz apart, and the code-phase
       profile of one line has several maxima of nearly equal level. The observed code phase holds
       0.82 of the predicted maximum (model trace of ``acq.strong_xcorr`` in ``make test-acq``), so
       a small difference decides which maximum wins, and comparing the positions of the two maxima
       fails. In a floating-point correlation run outside the bench, moving PRN 2 from 846.33 to a
       whole-sample code phase put the two maxima together. A frequency error of a few hertz is not the cause,
       since one line's profile does not move with it. The replica was also built at code phase 0
       and shifted after the correlation, which is wrong off a line because the wipe is not
       periodic within the block. At T = 1 ms the RTL keeps the leaks on PRNs 7 and 23 (2.6 and
       3.5 kHz from PRN 2), while the model, with the replica at PRN 2's code phase, puts both
       predicted maxima exactly at the observed code phases (``acq.strong_xcorr_1ms``). Finally a
       leak could take a weak satellite's best cell before the check.
     - high
     - The specification now starts the replica at the strong PRN's code phase, runs it at the
       frequency difference moved toward the nearest line by the strong PRN's frequency uncertainty,
       reads the prediction at the candidate's own code phase within one sample, and adds the
       cell's floor to it. Each PRN keeps four candidate cells and reports the first that is not a
       leak. The model and the RTL follow it and agree in every entry of these tests.
     - ``acq.strong_xcorr``, ``acq.strong_with_weak``, ``acq.strong_xcorr_1ms``,
       ``acq.cold_timing_check``, and ``acq.strong_with_weak_1ms`` (fails in the model too, see the
       known issues)
   * - An offset commit that completed in an edge cycle, or in one of the two cycles after it, and
       moved the next edge 36 to 37.75 cycles after that edge with a width of 20 and a guard of 16 was
       refused, although the specification accepts it. The in-pulse test was applied to the running
       schedule's own pulse and judged on the target, not on its edge cycle.
     - medium
     - The in-pulse test applies only to a pulse still high from before a disable, and refuses an
       applied commit unless the edge cycle of ``T + D`` is after ``w + G + n + 1``, as the enable
       rule does. The interval test alone keeps the next edge clear of the running pulse, which
       ``pps_pulse`` proves. The judge stays registered.
     - ``top.pps_commit_beside_pulse``, formal jobs ``pps_commit_decision`` and ``pps_pulse``
   * - A strobe in the first cycle after a reset that came 1 to 3 cycles after an accepted strobe
       fired ``a_accept_spacing`` or ``a_index_step``, because their look-back reached across the
       reset, although the design accepted the strobe as sample 0.
     - low
     - Both properties count cycles since the reset and check only values from after it. The same
       was done in the FFT output hold check and in the DDMTD's lost-flag check, which a core reset
       or a disable could also trip. The DDMTD's field checks judge each run by its request instead,
       as a later row says.
     - ``top.reset_strobe`` for the front end. The FFT and DDMTD lost-flag checks were tried only in
       benches that are not kept, and no kept test resets them in that window.
   * - A loop status read whose setup phase fell in the last cycle of a reset of 1 to 6 cycles fired
       ``p_status_requested`` in the first cycle after the reset. The check compared the access phase
       with a flop holding the request of the cycle before, and the reset had gated that request
       off. The read returned 0 after its one wait state, as specified.
     - low
     - The check applies only to a read whose setup cycle was out of reset. Every concurrent property
       of both tops was then read for a look-back that can reach a reset of its own domain, whether
       through ``$past`` and its kin or through a flop that samples a value for a later compare. One
       more was found. The DDMTD's ``p_run_count`` compared a run started just after a core reset
       with the glitch threshold that the reset had set back. It is mended with the field checks in
       the next row. Five look-backs that reach across a reset and hold there are listed in the
       known issues.
     - ``top.reset_read``, ``tts_dmtd.reset_core_start``
   * - New DDMTD fields written two cycles after a disable that came two cycles after an enable fired
       ``p_fields_copied`` at every helper phase, and new fields written two cycles after a disable
       that ended a one-cycle held request fired ``p_fields_held``. The helper still saw the
       withdrawn request through its synchronizer, started a short run and copied the fields as the
       legal write changed them. The core took no result from that run. ``p_run_count`` takes G from
       the same copy and had the same hole. Only the core reset form had been masked.
     - low
     - The three checks judge a run only when one unbroken request is up at its start edge and at the
       helper edge before it. The copy of a judged run is compared with the fields kept at the rise
       of its request, and the tag count is checked in judged runs. Every run that the core takes
       results from is judged. The core reset mask is removed, because a core reset withdraws the
       request too. Only checker code changed.
     - ``tts_dmtd.fields_after_disable``, ``tts_dmtd.reset_core_start``
   * - The handover unit's round-robin pick indexed the acquire-mode mailboxes with a signed 4-bit
       value, so in a four-state simulator channels 8 to 15 read as x and were never picked, and a
       netlist simulation from X carried the unknown to ``o_irq``.
     - high
     - The pick indexes with an unsigned channel value. No other signed index can go negative.
     - ``ffe_pick.order_all``, ``ffe_pick.single``, ``ffe_pick.wrap``, ``ffe_pick.handover``
   * - A write to the time-transfer core whose access phase a core reset held for more than one
       cycle was judged from region flops loaded only in the setup cycle. By the completing cycle
       they held 0, so values that the specification refuses (``SERVO_COUNTS`` with ``LOCK`` 0,
       ``TOD_SECOND`` below 1000, a ``TS_CTRL`` threshold of 0, ``SERVO_CTRL`` source 3) were
       accepted.
     - medium
     - The slave shows the transfer to the addressed region in every cycle of its setup and access
       phases, because APB4 holds the address and data until the transfer completes. Each region's
       refusal flop then holds the judgement of the completing write.
     - ``tts.reset_held_write``
   * - An enable, a disable and an enable of the DDMTD in back-to-back transfers, with ``GLITCH`` of 1
       and the first write about 7 cycles before a local beat edge, raised ``REF_LOST`` and counted
       a loss at the start of the new run, which the specification forbids. The helper had already
       taken the withdrawn request and ran it for about two helper cycles. The core raised its new
       request before the running level of that run came back, took the level as the start of the
       new run, and counted the rise of the lost flag when the helper restarted with cleared beats.
     - medium
     - The core trusts a stopped helper only 16 core cycles after it withdraws a request or leaves
       reset, which is longer than the round trip of about four helper and three core cycles. An
       enable within that time starts its run up to 16 cycles later. Assertions check that every
       withdrawal loads the guard and that a request is raised only with both synchronizers and the
       helper idle.
     - ``tts_dmtd.restart_in_flight``

Time-transfer and servo core
----------------------------

The plan of the time-transfer and servo core was reviewed before design work by a reviewer who had
only the requirements and the plan, with the same method. The core's specification is the time-transfer
and servo core interface specification, and the rows below name the tests in its benches.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The helper-ratio check was applied to the local beat. Its period is N/(1 + ε(N+1)), so a local
       clock 10 ppm off at N = 2^14 gives 14,077 helper cycles against 16,384. The check tripped on
       every beat inside the pull-in range, and the servo went to holdover with an empty average.
     - high
     - The mismatch check applies to the reference beat, whose period is N exactly when the helper
       clock is right. The local beat is only checked against the pull-in range of about 1/(4N), and
       that check raises status only.
     - ``tts.pull_in``, ``tts.pull_in_long`` in ``make test-tts-long``, ``tts.helper_mismatch``,
       ``tts_dmtd.mismatch``, ``tts_dmtd.local_range``
   * - A grandmaster disciplined by the GNSS pulse has no reference clock. The DDMTD then sent nothing,
       the servo saw a lost reference, entered holdover and never left it, because leaving needed
       DDMTD results. A lost pulse raised nothing.
     - high
     - Holdover is entered on faults of the selected source only: a lost beat or a mismatch in DDMTD
       mode, a missing pulse in pulse mode, no update within the timeout in firmware mode. Faults of
       the other sources are status only. A missing pulse raises its own interrupt.
     - ``tts.hold_pulse``, ``tts.hold_dmtd``, ``tts.hold_firmware``, ``tts_servo.holdover_other``
   * - The residual port held 16 bits of 2^-16 ns, which covers 1 ns of an 8 ns cycle, so a residual
       of 2.75 ns came out as 0.75 ns and a delay line after it placed the edge 2 ns early.
     - high
     - ``o_pps_fine`` and ``PPS_RESIDUAL`` hold 20 bits, up to 16 ns, and saturate beyond.
     - ``tts.pps_seconds``
   * - Receive stamps used the averaged phase, which is up to 3 ms old at N = 2^14 and M = 16. With a
       2 ppm offset the true phase moved by 2 to 6 ns in that time, and once it crossed the sampling
       edge the coarse cycle was also 8 ns wrong.
     - high
     - Receive stamps use the latest single-beat phase, extrapolated to the mark's cycle by the
       measured change per beat, and the fine flag is cleared when the extrapolation exceeds 1/8 cycle
       or the phase is older than two beats.
     - ``tts.stamps_rate``, ``tts.dmtd_sweep``, ``tts_stamp.rx_2ppm_k14_rise`` and the other
       ``tts_stamp.rx_2ppm`` tests
   * - Pulse stamps sampled on both edges of an 8 ns clock resolve only 4 ns, so a budget of 1 ns for
       every pulse stamp failed for half of all arrivals.
     - high
     - Pulse stamps are centred in their half-cycle interval and held to a quarter cycle. The 1 ns
       budget applies to transmit and receive stamps. The pulse loop's mean time error is reported,
       because the GNSS edges dither across the core's clock grid.
     - ``tts.pulse_stamps``, ``tts.pulse_loop``
   * - The receive toggle and ``i_pps_in`` reached their synchronizers under an 8 ns maximum or a
       false path only, so a layout with 2.5 ns on the toggle passed every check while the merge
       dated marks one cycle late, and 11 ps of skew at the pulse flops broke the quarter-cycle bound.
     - high
     - The constraints hold the toggle to 0 to 1 ns and ``i_pps_in`` to 0 to 0.4 ns at the first
       flops of both synchronizers, with clock latency included, and ``make synth-tts`` fails when a
       window is missed or not found. The clock latencies and the equal pulse offsets are layout
       requirements that no run has checked yet.
     - ``make synth-tts`` (stamp windows)
