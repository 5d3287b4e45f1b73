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
     - 94 of 100 handovers at 42 dB-Hz land within 20 Hz, against the requirement's 95. Every result
       matches the reference model bit for bit. The spread of the five-sum estimator is about 8.9 Hz
       at this level, so 20 Hz is 2.2 standard deviations and about 97% is expected. The fixed seed
       gives 94 (RMS error 9.5 Hz).
   * - ``coverage.cover_points``
     - 16 of the test plan's 22 cover points are not measured, because they need cover properties or
       covergroups in the top-level bench. The other 6 map to RTL branch arms and are hit.
   * - ``acq.strong_with_weak_1ms``
     - Fails in the model too. The satellite on PRN 13 at 42 dB-Hz, 20 dB below PRN 2, is not
       detected, because at T = 1 ms the leak of PRN 2 on its own line reaches the weak satellite's
       cell (370 Hz away) and raises that cell's second peak, so no candidate of PRN 13 passes the
       ratio test and the check never examines it. The RTL matches the model in every entry.

Mutants
-------

The mutant table holds deliberate test bugs, each applied to a copy of the repository. These rows
are not killed by their test. The first two are waived as equivalent, which is the requirements'
limit of two waivers. The others need a new test or an equivalence proof.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Row
     - Reason
   * - ``mutants.13``
     - Waived as equivalent. The sorted peak list keeps its used flags in order and treats an unused
       entry as beaten, so when neither the entry nor the one above it is beaten both entries are used
       and the mutated branch copies the same value.
   * - ``mutants.17``
     - Waived as equivalent. The first output of every transform carries ``o_first``, which forces the
       output position to zero, so the reset value of the output counter is never seen.
   * - ``mutants.7``
     - Survives ``e2e.*``. The reset value of the snapshot word slot is replaced at every capture
       start, so it is likely equivalent, but no proof has been run.
   * - ``mutants.19``
     - Survives ``fft.*``. The reset value of the transform direction is replaced by the first point
       of every transform, so it is likely equivalent, but no proof has been run.
   * - ``mutants.29``
     - Survives ``top.*``. No test reads ``TIME_CYCLE_HI`` after reset before any ``TIME_CYCLE_LO``
       read, which is the only way to see the reset value of its holding register.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Handover within 20 Hz in 95 of 100 trials at 42 dB-Hz
     - Missed by one trial (94 of 100, ``ffe.handover_rate``), first attempt. The trials drive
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
     - Not met. After pre-placement buffering, 18 endpoints in the acquisition drift multiplier fail
       by up to 0.762 ns, and the APB read path from ``i_paddr`` to ``o_prdata`` has 0.885 ns of slack,
       under a 10% margin. No placed timing exists. The three steps of ``make synth`` were run one by
       one on the sources of an earlier state, not end to end in one call.
   * - Area
     - The design synthesizes to about 744,000 cells with 80,278 flops. The FFT twiddle tables are
       logic (about 125,000 cells), and the acquisition result table (8,032 bits) and the loop channel
       state (10,672 bits) are flops, which passes the flow only with its memory limit raised to
       16,384 bits. Moving these into ROM and SRAM behind the wrappers is open.
   * - Layout (``make pnr``)
     - Not built or run. At this size the layout must run unit by unit or at reduced size.
   * - Coverage cover points
     - The cover points are listed with the failing tests above. Lines and branches reach 98.07% and
       95.71% with the three listed exclusions, and 93.54% and 90.83% without them.
   * - CI time
     - The full CI run (lint, elaboration, tests, proofs, coverage and mutants) takes longer than the
       aim of half an hour on 2 cores.

Weaknesses and untested paths
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 64-bit counter reads across a carry
     - Not tested. No counter can be preloaded and 2^32 cycles is out of reach in simulation, so only
       the holding registers are tested.
   * - Cross-correlation level test
     - The RTL compares the observed peak with the noise-free prediction alone, so with N above 1 a
       large margin is needed. The specification adds the cell's floor to the prediction, and the
       RTL does not have it yet.
   * - Long integrations
     - Tested at T = 2 ms and N = 6 and on one PRN and bin. A refused capture inside a cell is not
       tested.
   * - Acquisition status fields
     - ``detected_count``, ``phase``, ``prn`` and ``bin`` are not checked against a model.
   * - Bit-sync dump
     - The dump that decides bit sync sends the alignment without a rate update, so the rates follow
       one dump later.
   * - Lock flags
     - One threshold each and no hysteresis, so they can chatter near the threshold.
   * - Handover requests
     - Served one at a time. A second request is refused with START_BUSY for about 200 cycles.
   * - Handover power threshold
     - Resets to 0, which disables the weak-signal test. No default has been calibrated.
   * - Handover idle command
     - The CMD_IDLE that the handover sends on a weak result carries no run tag, because the command
       type has no tag field.
   * - Dual-port SRAM read of the word being written
     - The IHP dual-port macros leave it undefined, while the wrapper's model returns the old word. No
       design reads the word it writes in the same cycle (FFT delay lines, power RAM and FIFOs).
   * - Abort during a running capture
     - The snapshot cancel releases only a capture that is still armed. A capture that has started
       runs to its end, so a search started after such an abort can wait up to 10 ms for the snapshot.
   * - Snapshot cancel in the real writer
     - The cancel of ``mrl_fe_snap_ctrl`` is covered by its proofs and by a simulation assertion, but
       no simulation test drives it. ``acq.snap_cancel`` runs against the bench's capture model,
       and no top-level test aborts a search while a capture is armed.
   * - Resampler
     - One output in 128 sums 7 inputs instead of 8, so its amplitude is about 1/8 lower. The
       divide-by-4 scaling assumes noise-dominated input.
   * - PPS pulse overlap
     - The rule that every reported edge rises on ``o_pps`` is checked by a simulation assertion, not
       by the PPS proof, which also does not reach an edge.
   * - Top-level loop settings
     - The measurement test closes the loops with small untuned gains, so it checks no loss of lock.
       The end-to-end bench checks lock on the other channels during reconfiguration.
   * - End-to-end data bits
     - One whole data bit per channel is scored, because only bit sync with threshold 1 fits in the
       60 ms limit of a sample-level run.
   * - File size
     - ``mrl_acq_ctrl.sv`` holds about 829 lines of logic, past the split size of about 600 lines.
   * - Yosys state-machine pass
     - Turned off in synthesis because Yosys 0.69 crashes in it on this design, so state registers keep
       the encoding written in the RTL.
   * - Lowered lock or C/N0 window
     - Lowering ``lock_window`` or ``cn0_window`` below the current count during a window stretches
       that window to 256 plus the new length in dumps, and its sum is still judged against the
       threshold times the new length, so a loss of lock can be reported late. A change of profile
       restarts both windows.
   * - Top-level data bits for every dump length
     - The loop bench checks bit sync, data bits and their end sample indices for dumps of 1, 2, 4,
       5, 10 and 20 ms. The sample-level runs through the whole block (``e2e.cold_start``) cover one
       dump length.
   * - Leak prediction after a long search
     - A long search measures every detected PRN again on a fresh capture, and every phase 1 cell has
       its own captures, so the strong PRN's code phase and a weak candidate's code phase refer to
       different captures (up to about 1.6 samples of code drift over 0.3 s at the largest code
       Doppler, beyond the one sample that the check covers).
   * - Area of the cross-correlation check
     - ``make synth-acq`` gives 311,231 cells, 25,377 flops and 7.47 mm² for ``mrl_acq`` with the
       check, against 261,835 cells, 19,831 flops and 6.56 mm² with the earlier check (Synthesis and
       timing, section on the acquisition engine alone). Setup is met at the slow corner after
       buffering (worst slack 2.974 ns), and hold at the macro inputs fails before clock tree
       synthesis as before. Placed timing does not exist. No part of the check has been reduced for
       area yet.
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
     - A leak reaches cells up to about 1 kHz from its line and raises the second peak of a weak
       satellite's cell, so the weak satellite can fail the ratio test before the check sees it
       (``acq.strong_with_weak_1ms``).
   * - Cross-correlation margin
     - With N = 1 the margin must be at least 128, since a noise maximum reaches about 8 floors. The
       check then also demotes a real satellite whose peak is under 8 floors next to a strong one.
       Only the two strongest detected PRNs are predicted.
