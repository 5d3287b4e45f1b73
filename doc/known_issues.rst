Known issues
============

This list holds every failing test, missed target, unbuilt feature, waived check and known weakness
of the design, one line each with its reason. ``make test``, ``make coverage`` and ``make mutants``
report a failing check that is named here in literal form (for example ``ffe.handover_rate``) as a
known issue, and it does not fail the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``ffe.handover_rate``
     - 94 of 100 handovers at 42 dB-Hz land within 20 Hz, against the requirement's 95, after a second
       attempt. Every result matches the reference model bit for bit. The second attempt looked for
       losses in the fixed-point path and found none: the mean error is −0.07 Hz, a floating-point
       estimate from the same five sums also puts 94 of 100 within 20 Hz, and the prompt correlation
       after the start is at least 0.997. The spread of the five-sum estimator is about 8.9 Hz at this
       level, so 20 Hz is 2.2 standard deviations and about 97% is expected. The fixed seed gives 94
       (RMS error 9.5 Hz). Two runs of 1,000 trials with fresh seeds put 966 and 968 within 20 Hz
       (95% Wilson intervals 95.3 to 97.6% and 95.5 to 97.7%, ``make test-ffe-stats``).
   * - ``tts.helper_mismatch``
     - Fails on its first limit: ``DMTD_REF_PERIOD`` reads 1,020 for a reference beat period of 1,024
       helper cycles, against the ±2 cycles the bench set before its first run. The clocks carry
       10 ps RMS jitter, and at N = 2^10 one helper cycle is 7.8 ps of phase, so the deglitched edge
       tags move by several cycles and so does their difference. The specification's sentence that the
       reference period is N exactly holds only without jitter, and it gives no tolerance. The
       mismatch flag itself behaves as specified (clear at 1,024 and 1,056, set at 512 and 1,120).
   * - ``tts.dmtd_sweep``
     - Fails on its first limit for the same reason: the reference beat period reads 1,023 where the
       bench expects exactly 1,024 with syntonized clocks and 10 ps RMS jitter. Every phase and receive
       stamp of the sweep is within its limits (RMS 8.4 ps, worst 27.0 ps).
   * - ``acq.strong_with_weak_1ms``
     - Fails in the model too, after a second attempt. At T = 1 ms the leak of PRN 2 (62 dB-Hz) is
       as strong as the satellite on PRN 13 (42 dB-Hz), so no change of the ratio test reaches it.
       In its own cell (−250 Hz) the satellite's sum is 5.2 floors at code phase 1,857, under the
       cell's peak of 6.0 floors at code phase 1,647, which is the leak. The satellite is therefore
       the peak of no cell and is in no candidate. The four candidates of PRN 13 are leaks of 5.9 to
       8.0 floors in other cells. As a candidate it would still be judged a leak, because with
       M = 128 the check demotes every peak under 8 times its floor plus 8 times the predicted leak
       (0.35 floors at its code phase), which is 10.8 floors here. These figures come from a
       temporary trace of the reference model on this test at seed 1, which is not kept in the
       bench. The RTL matches the model in every entry (``make test-acq``).


Mutants
-------

The mutant table holds deliberate test bugs, each applied to a copy of the repository. The row
below is not killed by its test and has no equivalence proof, so it is waived as equivalent, within
the requirements' limit of two waivers. Rows 7, 13 and 19 also survive their tests, but
``make formal`` proves them equivalent, as the test plan describes under Equivalence proofs. Rows 7
and 13 are judged by their proofs alone and are not simulated by ``make mutants``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Row
     - Reason
   * - ``mutants.17``
     - Waived as equivalent. The first output of every transform carries ``o_first``, which forces the
       output position to zero, so the reset value of the output counter is never seen at an output
       point. Since the outputs hold between output points, the counter's reset value does show on
       ``o_index`` before the first output after reset, which the port table leaves undefined.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Handover within 20 Hz in 95 of 100 trials at 42 dB-Hz
     - Missed by one trial (94 of 100, ``ffe.handover_rate``), second attempt. The trials drive
       ``mrl_ffe`` from modelled prompt sums without 2-bit quantization. The end-to-end bench saw 20
       handovers at 47 to 50 dB-Hz within 17 Hz.
   * - Cold search within 40 ms after the snapshot
     - Met at 35.59 ms with 8 detected PRNs and the cross-correlation check off (``acq.cold_timing``).
       With twelve satellites, one of them at 60 dB-Hz, 11 PRNs detected and the check on
       (``acq.cold_timing_check``), the RTL takes 36.67 ms. In the model that search needs 1,453
       forward transforms, 36.36 ms at 2,048 cycles each before fill and drain. A search with all
       32 PRNs detected is not measured. The figures are from ``make test-acq`` at seed 1. A run of this test alone gives slightly different ones,
       because the capture start index depends on the tests before it.
   * - Timing at 81.84 MHz, slow corner
     - Met before placement. ``make synth`` on this release's sources gives 2.153 ns of worst setup
       slack after pre-placement buffering and no endpoint under the 1.222 ns margin. After global
       route every baseband unit but ``mrl_corr`` meets setup, and only ``mrl_fe`` was routed to
       the end (``make pnr``, rows below).
   * - Area
     - Met. ``make synth`` gives 461,078 cells and 57,457 flops against the target of 520,000 cells,
       with the flow's default ``SYNTH_MEMORY_MAX_BITS`` and no flop array over 4,096 bits.
   * - ``make pnr`` as a whole
     - Not met and not run as one command. Only ``mrl_fe`` finished, and it met every target. The
       other units were laid out one by one with ``NUM_CORES=2``, up to nine at once on 8 cores,
       and were stopped in detailed routing or earlier when the session ended, so their DRC,
       antenna and final timing figures are missing. On this platform pin access alone takes up to
       half an hour per call for a unit of 40,000 cells on two loaded cores, and detailed routing
       several hours. The layout document (Results) gives every figure.
   * - ``pnr.mrl_csr``, ``pnr.mrl_time``, ``pnr.mrl_ffe``, ``pnr.mrl_loop``
     - Setup and hold met at both corners after global route, with thin setup slack at the slow
       corner: 0.007 ns (``mrl_csr``, APB inputs to ``o_pslverr``), 0.185 ns (``mrl_time``),
       0.161 ns (``mrl_ffe``) and 0.073 ns (``mrl_loop``). Detailed routing had not finished, so
       the routed timing is unknown. ``mrl_csr`` and ``mrl_loop`` ran with the first version of the
       hold repair after global route, which did not keep the setup margin.
   * - ``pnr.mrl_corr``
     - Setup missed at the slow corner after global route by 0.258 ns (total −5.243 ns) at
       ``start_index_r`` of channel 3, at the reduced size of 4 channels on 2 lanes. The first
       version of the second hold repair put delay cells on a path that is both the hold path from
       ``i_bb_index`` (0.3 ns minimum input delay against 1.4 ns of clock latency) and part of the
       long path into the register. The current version keeps the setup margin, but was not run on
       this unit. Detailed routing had not finished.
   * - ``pnr.mrl_tts``
     - Missed. The layout of this release's sources reached global route and was in detailed
       routing when the results were written. After clock tree synthesis setup misses by 0.508 ns at
       the slow corner (total −7.651 ns, worst from ``i_rst_n`` to ``o_pslverr``) and hold at the
       first flops of both pulse synchronizers by 1.280 ns slow and 0.801 ns fast. After global
       route setup misses by 1.365 ns at the slow corner (total −366.843 ns), worst from
       ``o_slew_remain`` of the time-of-day counter to an interrupt status flop through a chain of
       about 30 buffers that the repairs after global route left on it, and the pulse windows miss
       hold by 1.275 ns slow and 0.776 ns fast. The fast corner meets setup (0.875 ns). The hold
       repair cannot add the 1.3 ns that the 0.4 ns window needs after the clock tree's 1.6 ns of
       latency: neither the margin repair nor the repair to zero slack of
       ``syn/pnr/grt_repair.tcl`` changes it. The windows need a delay chain matched to the clock
       tree, placed by hand or by a dedicated repair, which was not tried. The layout document
       (Results) gives the figures of each stage.
   * - ``pnr.mrl_acq``
     - Laid out whole (231,233 cells with 25 macros, die 15.8 mm²) up to clock tree synthesis only,
       where setup misses by 2.628 ns at the slow corner (total −313.534 ns), worst on the
       ``o_result`` port read from the result table macro, which with the chip-port budget at a unit
       port and the wires of a 4 mm die has too little time. Registering that port, or laying out
       the unit with its macros placed near the port, was not tried. At the speed of this
       platform's router the whole unit needs far longer than a session, and a hierarchical layout
       with the transform as a hard block was not tried.
   * - Hold at SRAM pins after routing
     - The first layout of ``mrl_fe`` in this release repeated the earlier miss (hold −0.122 ns
       slow, −0.017 ns fast at the snapshot macros' address pins). The second hold repair after
       global route (0.45 ns) mended it in ``mrl_fe`` (0.366 ns and 0.170 ns). No other unit with
       macros was routed to the end, so the margin is shown on that unit only.
   * - ``pnr.mrl_top``
     - The whole design is not laid out as one block. Earlier whole-design runs stopped after
       global placement with −5.737 ns of setup slack at the slow corner; the requirements allow the
       unit-by-unit layout above instead.
   * - CI time against the half-hour aim
     - The requirements aim at half an hour for CI once every unit runs at the top level. ``taskset
       -c 0,1 bash .ci/run`` on this release's RTL, benches and proofs took 1,574 s (26 minutes) on
       2 cores of an 8-core machine whose other cores ran two simulations, within the aim by 226 s:
       lint 11 s, elab 7 s, test 997 s, formal 161 s and mutants 395 s. The same command missed the
       aim on the two releases before, which had nearly the same benches: 2,200 s (37 minutes) with
       the other cores nearly idle, and 3,608 s while two layouts and another test run loaded them
       (load average about 8). The aim is therefore met only on a lightly loaded machine, with little
       margin, and every run so far was within the 45 minutes that CI must fit on a 2-core machine.
       ``make test`` is CPU-bound, most of it in the acquisition bench's one simulation and the
       top-level data-bit and loss-of-lock tests, which simulate tens of milliseconds of signal. A
       dedicated 2-core machine was not tried. Coverage is not part of CI and is run by hand.

Weaknesses and untested paths
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - PPS proofs by lemmas
     - ``pps_schedule`` assumes the commit lemmas, which their own jobs prove, and ``pps_pulse``
       assumes the lemmas and the schedule properties. One job asserting everything did not finish in
       10 minutes.
   * - Lock reset settings
     - The reset values of ``LOOP_LOCK_CONFIG``, ``LOOP_CN0_CONFIG`` and ``LOOP_LOSE_CONFIG`` are
       derived for the 1 ms reset profile (declare at 35 dB-Hz, lose 6 dB lower, windows of 20 dumps).
       With K ms dumps they stand for a level 10·log10(K) dB lower. The end-to-end bench writes the
       declare thresholds and keeps the reset lose thresholds.
   * - Loss of lock at the top level
     - ``top.lock_lost_profiles`` covers the loss of phase lock on 20 ms dumps. Code lock cannot fall
       on 20 ms dumps within 60 ms of signal, because the windows restart at 21 and 41 ms and the next
       pair of dumps ends at 61 ms. Channel 1 of that test loses lock through noise, with a chance of
       about 0.05% per seed of no loss by the check, and ``top.lock_lost_defaults`` has about a 0.5%
       chance per seed that neither flag falls within its window. Both were run on the default seed.
   * - Assertions after a reset in the FFT and DDMTD
     - ``a_outputs_held`` of ``mrl_fft`` and ``p_lost_after_silence`` of the DDMTD skip the cycles
       whose look-back reaches before a reset. No kept test resets these units inside that window.
   * - Look-backs kept across a reset
     - Five properties read a value from the last reset cycle in the first cycle after it and hold
       there, so they were left as they are. ``p_setup_first`` of ``mrl_tts_csr`` (an assumption)
       reads ``i_psel``, which the master drives through the reset. ``a_toggle_cause`` of the
       reference stamp unit sees ``toggle_r``, which has no reset and holds. ``p_ack_needs_req`` of
       the handshake sees ``ack_r`` loaded from ``req_sync`` in reset. ``a_replica_near`` of the
       cross-correlation line has no reset and holds for any value of its pipeline. ``p_enable_judged``
       of the PPS unit holds only because ``enable_blocked_r`` resets to 1 and ``PPS_START`` to 0, so
       a change of either reset value would make it fire in the first cycle after a reset.
   * - Snapshot RAM address check at power-up
     - ``a_addr_range`` of ``mrl_fe_snap_ram`` has no reset qualifier and fires at the first clock
       edge when the flops start at random values, before the reset clears the write register. The
       benches that include ``mrl_fe`` start from zero, so it does not fire there. It was seen in a
       scratch run with ``--x-initial unique``, which is not kept.
   * - Reads set up in the last reset cycle
     - ``top.reset_read`` reads one register of each region at each reset length, so most
       registers are read at one length only, and writes set up in reset are not tested. Some
       registers (``ID``, ``VERSION``, ``CMD_ISSUE``, ``MEAS_STATUS``, ``ACQ_RESULT_FLAGS``,
       ``HO_CH_STATUS``) read the same before and after the reset, and most read 0 whether they take
       their value in the first access cycle or one cycle later, so the test does not pin that cycle
       for them.
   * - Top-level read checks
     - ``check_epoch_control_readback`` passes a 65-bit value to a 64-bit compare, so the PSLVERR of
       that ``EPOCH_NEXT`` read is dropped. The ``PPS_EDGE`` and ``EVENT_STAMP`` reads of the
       top-level tests ignore PSLVERR, and the ``PPS_EDGE`` check skips reads within 8 cycles of an
       edge for a reason not examined. An ``EPOCH_NEXT`` read in the cycle after a fall is not
       directed, and was not hit on the default seed.
   * - Top-level tests run alone
     - The random draws carry on from test to test in one binary, so a test run alone sees other
       scenes. Only the four tests that mutant rows name alone (``registers``, ``measure``,
       ``hold_reset``, ``visits``) were run alone.
   * - PPS disable in the top-level model
     - The bench's model applies a PPS disable written in cycle ``w`` before it steps cycle
       ``w + 1``, so it would drop an edge due in ``w + 1``, which the specification still drives.
       No test writes a disable in the cycle before an edge.
   * - Register tests without traffic
     - The read-back and wait-state tests still run with the sample stream stopped.
       ``top.reg_refusal_traffic`` repeats the refusals while channels track and epochs and PPS edges
       run.
   * - Mutant row 33
     - Killed only by the acquisition bench's search watchdog, which the mutant runs set to
       17,000,000 cycles. ``make test-acq`` keeps the bench's 40,000,000 cycles and so does not check
       that limit. A test added with a longer search would fail in the acquisition rows that reach it
       and count as their kill, so the limit in ``scripts/mutants.py`` must then be raised.
   * - Concurrent assertions in the proofs
     - ``read_slang`` defines ``SYNTHESIS`` unless told otherwise, so no proof reads the concurrent
       assertions, which lie under ``ifndef SYNTHESIS``. Yosys would reject them if they were read.
       The proofs cover the ``ifdef FORMAL`` checks, and the concurrent assertions (the ``a_*`` of
       the acquisition units and the handshake's properties among them) are checked in simulation
       only. The PPS unit's formal checks skip the first cycle after each reset, so the enable rule
       is checked there in simulation only.
   * - Long integrations
     - Tested at T = 2 ms and N = 6 and on one PRN and bin. A refused capture inside a cell is not
       tested.
   * - Acquisition status fields
     - ``detected_count``, ``phase``, ``prn`` and ``bin`` are not checked against a model.
   * - Handover requests
     - Served one at a time. A second request is refused with START_BUSY for about 200 cycles.
   * - Dual-port SRAM read of the word being written
     - The IHP dual-port macros leave it undefined, while the wrapper's model returns the old word. No
       design reads the word it writes in the same cycle (FFT delay lines, power RAM and FIFOs).
   * - Handover register reset values
     - No top-level test reads ``HO_MIN_LEAD`` or ``HO_POWER_THRESHOLD`` after reset. The handover
       bench judges handovers against ``mrl_ffe_pkg::POWER_THRESHOLD_RESET``, the constant that the
       register block loads, and the end-to-end tests run with both reset values.
   * - Resampler scaling
     - The divide-by-4 scaling of the resampler outputs assumes noise-dominated input. The loss check
       of the short outputs (``fe.resampler_loss``) covers the sums before rounding and clipping.
   * - Abort during a running capture
     - The snapshot cancel releases only a capture that is still armed. A capture that has started
       runs to its end, so a search started after such an abort can wait up to 10 ms for the snapshot.
   * - Snapshot cancel in the real writer
     - The cancel of ``mrl_fe_snap_ctrl`` is covered by its proofs and by a simulation assertion, but
       no simulation test drives it. ``acq.snap_cancel`` runs against the bench's capture model,
       and no top-level test aborts a search while a capture is armed.
   * - Top-level loop settings
     - The measurement test closes the loops with small untuned gains, so it checks no loss of lock.
       The end-to-end bench checks lock on the other channels during reconfiguration.
   * - End-to-end data bits
     - One whole data bit per channel is scored, because only bit sync with threshold 1 fits in the
       60 ms limit of a sample-level run.
   * - Yosys state-machine pass
     - Turned off in synthesis because Yosys 0.69 crashes in it on this design, so state registers keep
       the encoding written in the RTL.
   * - Lowered lock or C/N0 window
     - Lowering ``lock_window`` or ``cn0_window`` below the current count during a window stretches
       that window to 256 plus the new length in dumps, and its sum is still judged against the
       threshold times the new length, so a loss of lock can be reported late. A change of profile
       restarts both windows.
   * - Top-level data bits
     - ``top.data_bits_short`` and ``top.data_bits_long`` score one whole bit per channel, because the
       first whole bit after bit sync ends 41 ms after the start and the next one would pass the
       60 ms limit of a sample-level run.
   * - Data-bit FIFO overflow through the registers
     - Cannot be reached at the top level. Each of the 16 channels can push at most two whole bits
       within the 60 ms limit of a sample-level run (the test plan gives the count), so the 33rd push
       never comes. The loop bench checks the overflow at the ``mrl_loop`` ports, but the count in
       ``LOOP_BIT_FIFO_DROPPED`` and the ``BIT_OVERFLOW`` interrupt bit have no test.
   * - FFT twiddle tables of 256 and 1,024 points
     - Generated like the others, but no bench instance has a stage of those groups (L = 8 or 10), so
       ``cosine_256``, ``sine_256``, ``cosine_1024`` and ``sine_1024`` are not simulated.
   * - Size of the mutant 19 proof
     - ``formal.mutant_19`` proves the reset value of the transform direction equivalent at L = 3
       with 4-bit data only. Miters with 16-bit data at L = 3 were stopped undecided after 4 to 16
       minutes of ABC ``pdr`` on a loaded machine. The direction tag reaches the data only through
       the sign choices of the rotation and of the twiddle, so the result is expected to hold at
       every size, but the two instances in ``mrl_acq`` (L = 11, 16 bits) are not proven.
   * - Gate-level bench on the RTL
     - Verilator has only two states, so the X checks of ``make gate-sim GATE_NETLIST=rtl`` cannot
       fail. They are meaningful only on the netlist in Icarus.
   * - Leak prediction after a long search
     - A long search measures every detected PRN again on a fresh capture, and every phase 1 cell has
       its own captures, so the strong PRN's code phase and a weak candidate's code phase refer to
       different captures (up to about 1.6 samples of code drift over 0.3 s at the largest code
       Doppler, beyond the one sample that the check covers).
   * - Abort during the cross-correlation check
     - PRNs decided before the abort keep their new entries, and no entry is marked refined. No test
       aborts a search in this step.
   * - Entry floors of the check
     - ``mrl_acq_decide`` keeps the floor of every entry in 32 registers of 32 bits, which is the
       1,024-bit limit for flops.
   * - Cross-correlation candidates
     - A PRN keeps four candidate cells. A strong satellite leaks on every 1 kHz line of the grid, so
       a weak satellite behind four or more stronger leaks of its own PRN is lost. In
       ``acq.strong_with_weak`` it is the fourth candidate, behind the leaks on the three lines of the
       grid.
   * - Cross-correlation check at T = 1 ms
     - A leak reaches cells up to about 1 kHz from its line. Next to a satellite 20 dB stronger, a
       weak satellite at 42 dB-Hz can lie under the leak's peak in its own cell, where no candidate
       keeps it, and the margin of 128 that N = 1 needs also covers it at N = 10
       (``acq.strong_with_weak_1ms``). Reporting it would need candidates beyond the peak of each
       cell and a margin for the leak term apart from the floor term.
   * - Cross-correlation margin
     - With N = 1 the margin must be at least 128, since a noise maximum reaches about 8 floors. The
       check then also demotes a real satellite whose peak is under 8 floors next to a strong one.
       Only the two strongest detected PRNs are predicted.
   * - Access types in the register header
     - The header carries no access types, so ``scripts/check_regs.py`` compares offsets, fields,
       reset values and stated constants only. Access is checked at the pins by ``top.reg_readback``
       and ``top.reg_refusal``.
   * - Weak handover idle command
     - The ``CMD_IDLE`` of a weak handover now carries the start engine's command in every field but
       the op, channel and tag, instead of zeros, to take the run checks off the ``o_cmd`` cone.
       ``mrl_corr`` acts on an idle command by its op, channel and tag only. That it never uses the
       other fields of an idle (``start_index`` is copied while the channel is idle and reloaded by
       the next start) was read in the correlator's RTL, not proven, and the top and end-to-end
       benches pass with it.
   * - Early edge compare of the PPS commit judge
     - ``commit_fire_r`` holds the edge compare of the next cycle without the write strobe, so it is
       exact only in the two commit cycles that read it. The formal lemma and
       ``p_commit_judged_ahead`` state it for those cycles only.
   * - Item
     - Reason
   * - Size
     - ``make synth-tts`` gives 60,360 cells and 5,638 flops with five 64x22 SRAM macros
       (1.02 mm² before placement), against the plan's budget of about 20,000 cells. The servo's shared multiplier and sequencer (about 17,000 cells),
       the timestamp arithmetic with its extrapolation multiplies and the time-of-day counter's
       parallel carry paths are the largest parts. No area target is set by the requirements.
   * - Timestamp FIFO in SRAM
     - The 16 entries of 105 bits exceed the 1,024-bit limit for flops, so they sit in five 64x22
       macros, of which 16 words are used. The macros take 196,992 um², more than the 191,000 um² of
       the flop FIFO they replace. Before layout the macros' data inputs miss hold by up to 0.506 ns,
       which the layout's hold repair must fix. After global route of the core these inputs met hold;
       the only hold misses left were the pulse windows.
   * - Clock constraints
     - The constraints bound each crossing by one period of the receiving clock with
       ``set_max_delay -ignore_clock_latency`` instead of ``set_clock_groups -asynchronous``,
       because OpenSTA drops such bounds between asynchronous groups. The receive toggle and
       ``i_pps_in`` are held to windows at the first flops of their synchronizers, with clock
       latency included (interface specification, Timing constraints). ``make synth-tts`` meets the
       windows, but its clocks are ideal and it checks only their data part. The layout of the core
       (``make pnr``) reads the same constraints and checks the windows with clock latency. The pulse
       windows miss hold there (``pnr.mrl_tts`` in the targets table). Two matchings are layout
       requirements that no constraint checks. The delays of ``i_clk`` and ``i_clk_ref`` to the
       DDMTD's sampling flops are false paths, and every fine receive stamp (within 1 ns) depends on
       them. The quarter-cycle bound of pulse stamps needs equal offsets of ``i_pps_in`` at its two
       first flops, which the pulse window only bounds (interface specification, Timing
       constraints). A layout that meets the window can therefore exceed that bound by about 0.13 ns
       at the slow corner.
   * - Metastability
     - No bench models a metastable flop. The reference-reset sequence of the receive toggle, the
       order of the two receive synchronizers and the edge cases of the pulse synchronizers rest on
       the timing argument in the timestamp unit's design document, not on simulation.
   * - Stopped helper clock
     - If ``i_clk_dmtd`` stops, the DDMTD's lost and mismatch levels freeze in the helper domain and
       the core sees no loss. Only the servo's ``SERVO_DMTD_TIMEOUT`` catches it, and an enable
       written while the helper clock is stopped never starts a run.
   * - Handshake proof bounds
     - ``handshake.sby`` proves the crossing after a helper reset alone only while the helper clock
       runs at most twice as fast as the core clock, and with both resets asserted together at
       power-up. Without the ratio bound the proof fails.
   * - DDMTD glitch threshold
     - With 10 ps RMS jitter the beat transitions chatter over about ±60 helper cycles at N = 2^14,
       so ``GLITCH`` must exceed that. A threshold that is too small gives extra edges, and results
       that come faster than the handshake are replaced, which shows as a gap in their numbers.
   * - DDMTD result delivered in the cycle after a disable
     - A result that the crossing captures in the strobe cycle of a disable write reaches the core
       in the next cycle, with ``ENABLE`` already 0. The scratch random bench saw 6,430 such results.
       The specification says that a result in flight when ``ENABLE`` falls is dropped whole, and does
       not say whether a result captured in that cycle counts as in flight.
   * - Receive stamps with a slow local clock
     - When the local clock is slower than the reference, the local beat edge that dates the phase
       can be uncertain by one beat, and the middle value used costs up to 250 ps within the
       ``N/16`` limit on the slope.
   * - Marks of two sources close together
     - A stamp waits up to 2 cycles for the shared adder. A stamp of a source whose earlier stamp is
       still waiting is dropped and counted. Receive marks at the allowed spacing of 4 reference
       cycles, and pulses, can in rare phases be detected 2 cycles apart, and then a stamp can be
       dropped when another source is active in the same cycles. The staging is simulated, not proven.
   * - Pulse stamp duty cycle
     - Pulse stamps assume a 50% duty cycle of ``i_clk``. A duty error adds to the pulse error.
   * - Gate-level start from X
     - The receive toggle and its flag stay unknown until the first reference reset ends.
   * - Servo settings written during an update
     - The program reads the gains, limits and thresholds in different steps, so an update can see a
       mix of old and new values. Firmware must write them between updates. Not tested.
   * - Second length written while a servo step is pending
     - The time-of-day unit refuses a ``TOD_SECOND`` write in the strobe cycle of a servo step, and
       the servo tests the step's range again against the second of its strobe cycle.
       ``tts.step_second_write`` and ``tts.step_second_range`` check writes completing from 4 cycles
       before to 4 cycles after the strobe. A write in the strobe cycle of a step that this test
       drops is accepted (seen in a scratch run, not kept). The specification refuses a write "in a
       cycle in which the servo strobes a step" and does not say whether a dropped step counts, so
       no test judges it.
   * - Servo step in LOCKED
     - A step update in LOCKED with an error above ``SERVO_UNLOCK_THRESHOLD`` returns the servo to
       TRACK and raises ``SERVO_STATE`` and ``LOCK_LOST``, whether the step is made or dropped by the
       range test in its strobe cycle (seen in a scratch run, not kept). The specification says
       that a dropped step raises nothing, and also that every state change raises ``SERVO_STATE``,
       and it does not say whether the unlock rule applies to a step. The bench's servo model keeps
       LOCKED after a step. No test judges the state or these two interrupts after a step.
   * - Servo proofs
     - The servo has no formal proof. Its unit bench compares every output in every cycle with a
       fixed-point model.
   * - Bench limits set before the first run
     - The top-level bench holds the DDMTD sweep spread to 50 ps, the locked phase error to 30 ps RMS
       and 150 ps worst and the pulse loop's mean error to 1 ns. The specification gives no such
       figures, so these limits are the bench's own.
   * - DDMTD phase check of ``tts.dmtd_average``
     - The check first held each read phase to ±80 ps of the true phase and was changed, after the
       first run against the design, to a bound of one beat's drift, because a result is up to one
       beat old when it is read. This is a change of the bench's reference, not of a figure of the
       specification.
   * - Write refusal judged a cycle ahead
     - Each register region judges the written value in the cycle before the write completes, from
       the address and data that the slave shows it in every cycle of the transfer. This relies on
       APB4's rule that the master holds the address, data and strobes until the transfer completes,
       which the slave assumes (``p_held_from_setup``) and which the benches follow. The servo unit
       bench takes three cycles per access, which merges two cases of its cancel test. The stamp
       region's read data is no longer zero outside reads; the slave uses it only for accepted
       reads. The proof environment of the time of day and the unit benches of the four regions still
       drive the region's transfer view in the setup cycle only, as the slave did before, so an
       access phase held across a core reset is covered by ``tts.reset_held_write`` at the top level
       alone and not by the ``tod_step`` and ``tod_sums`` proofs.
   * - First synchronizer flop without reset
     - The first flop of every synchronizer samples its input during reset. A bench that leaves a
       synchronized input unknown during reset sees the unknown one cycle earlier than before.
   * - Receive marks in the first cycles after a core reset
     - The rule that a receive or pulse mark in the first 4 cycles after the core reset is ignored
       cannot be seen at the pins, because ``TS_CTRL`` resets with those sources off, so the top-level
       bench does not check it. That a result is never delivered twice across a helper reset is
       proven on the handshake and not visible at the pins.
   * - Mutant share
     - The core has ten mutant rows, two per unit, rather than thirty, to keep CI within its time.
