=========
Test plan
=========

The top-level bench drives ``mrl_top`` through its pins only: the sample port, the APB4 slave,
``i_event``, ``o_pps`` and ``o_irq``. The one exception is ``counter_carry``, which overwrites a time
counter from the bench to reach a carry. Expected values come from a transaction-level reference model
written from the interface specification, never from the design. Unit benches for ``mrl_fft``,
``mrl_corr``, ``mrl_loop`` and ``mrl_acq`` are described by their own sections.

Top-level bench
===============

The bench is plain class-based SystemVerilog under Verilator. It is built once, and every test is a
case of the same binary, chosen with a plusarg. Each test starts from a reset, so you can run any of
them alone. The random draws carry on from one test to the next, so a test run alone sees other
scenes than it does after other tests, and it must pass in both.

.. code-block:: sh

   make test-top                                    # every test, default seed
   make test-top TOP_TESTS=measure,pps TOP_SEED=7   # a list of tests, another seed

Each test prints progress lines, then ``PASS top.<name>`` or ``FAIL top.<name>: <reason>``. A cycle
watchdog prints ``FAIL top.watchdog`` if one test runs for more than 6,000,000 cycles. Assertions in the RTL are enabled, and a failed
assertion stops the run. ``make test-top`` then prints ``FAIL top.<name>: simulation ended without a
result`` for the test that was running, and the tests after it in the list do not run.

Components
----------

=============================== ===================================================================
Component                       Contents
=============================== ===================================================================
``mrl_signal_pkg``              Seeded generator (splitmix64, Box-Muller), C/A code from the G2 seed,
                                RF front-end model
``mrl_model_pkg``               Front end, channel and time unit reference model
``mrl_apb_pkg``                 APB4 master driver
``mrl_reg_pkg``, DPI-C lookup   Register layer whose offsets, masks and shifts are read from
                                ``include/mrl_regs.h`` by name, so the header itself is tested
``mrl_monitor_pkg``,            Probe bound into ``mrl_corr`` that records the lane visit points, the
``mrl_corr_probe``              commands, the loop updates and the mailbox pops
``mrl_time_deposit``            Module bound into ``mrl_time_base`` that overwrites the cycle or
                                sample counter on request, for the counter carry test
``mrl_cover_pkg``,              Covergroup of the test plan cover points, and a module bound into
``mrl_pin_cover``               ``mrl_top`` that samples the reset cover points at the pins
``mrl_top_env_pkg``             Per-cycle stimulus and checks, scoreboard for records and dumps
``mrl_top_test_pkg``            The tests
=============================== ===================================================================

The RF model produces up to 12 satellites. Each has a code phase, a carrier Doppler, a code Doppler of
the carrier Doppler divided by 1540, a random carrier phase and 50 bit/s data bits. Thermal noise of
unit variance per component is added at the satellite's C/N0. The amplitude is
``2 sqrt(C/N0 / fs)`` in the real format and ``sqrt(2 C/N0 / fs)`` per component in the complex format,
with fs = 16.368 MHz. The sum is quantized to 2-bit sign-magnitude with the magnitude threshold at one
noise sigma. The real format puts the signal on an IF (4.092 MHz by default), and the complex format
on I and Q. A band-limited option passes the code through a three-tap FIR ([0.25, 0.5, 0.25] at
1/16 chip spacing). The generator's sample count restarts at 0 with the reset of every test,
so a start placed on a satellite's code epoch matches the samples that the satellite produces.

Reference model
---------------

The model is bit-exact for the sample path, the 16 channels and the time unit.

* The front end decodes each accepted strobe, mixes it with the 32-bit IF NCO and saturates to
  [-7, 7]. A register change applies from the first strobe accepted after its write completes.
* Each channel runs the carrier wipe, the three replicas with the fractional boundary weighting, the
  six accumulators, the code and carrier NCOs, the chip, ms-in-bit and bit counters and the dump rule.
  Commands apply at sample N(w) of the write of ``CMD_ISSUE``. An IDLE removes whatever waits in the
  slot.
* Loop updates are taken from the ``i_loop_upd`` port of ``mrl_corr`` and applied by the model's own
  rules (tag check, separate rate and align slots, apply index, alignment at the ms boundary). The loop
  arithmetic itself is checked by the loop unit bench, so the top bench checks every NCO phase in
  closed loop without repeating it. With all loop gains at their reset value of 0, the loop engine
  returns the starting rates given through ``INIT_COMMIT``, so the channels run open loop.
* The time unit model places periodic and one-shot epochs, applies the minimum spacing and the FIFO
  room rule, numbers the records, and runs the PPS schedule (target, interval, period, pending offset,
  guard, refusals) and the event merging.

Checks made in every test
-------------------------

* Visits. For every sample, the set of channels that ``lane_visit_valid`` reports must equal the set
  that the model has running, with no channel twice. The check runs per channel and sample, 22 cycles
  after the sample's strobe.
* Dumps. Every mailbox pop seen at ``mrl_corr`` must match the model's dump of the same channel, tag
  and sample index in all fields, including the six sums.
* PPS. The level of ``o_pps`` must equal the model in every cycle. The residual is compared exactly
  in 2^-16 cycle units, so its error against the target is far below the 1/16 cycle (0.76 ns) that
  use case 4 allows.
* Records. Every record read from ``MEAS_DATA`` is compared word by word with the model, header
  included. The lock flags of a running channel are compared with ``i_code_lock`` and
  ``i_carrier_lock`` of ``mrl_corr`` in the baseband strobe cycle of the epoch sample, because their
  values come from the loop engine.
* Commands. Every command seen on ``i_cmd`` of ``mrl_corr`` must equal, in order, the command built
  from the staging registers by an accepted write of ``CMD_ISSUE``, and a refused write must send
  none.
* APB. In every cycle, ``o_pslverr`` must not be high without ``o_pready``, and ``o_prdata`` must be 0
  outside read access cycles.
* Bit edges. A mailbox pop with ``bit_synced`` set must have ``ms_in_bit + length_ms`` of at most
  20, so no dump after bit sync straddles a bit edge.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 16 68 16

   * - Test
     - What it checks
     - Covers
   * - registers
     - Identification and reset values against the header (42 registers that reset to 0, the three
       lock detector settings, the profile dump lengths of 1), SCRATCH read and write, sub-word
       writes, writes to every read-only register, unmapped addresses, addresses past the handover
       registers and the reserved region (PSLVERR and read data 0), write-only registers reading 0,
       pops of the empty measurement, event and data-bit FIFOs, refused command opcodes, a command
       to a busy slot, IDLE replacing a waiting START, START to a running channel, refused epoch
       period, PPS width and guard, an offset commit while PPS is off, and the cycle and sample
       counters read in a known access cycle
     - APB, header
   * - measure
     - 16 channels in track, 12 of them on generated satellites (45 dB-Hz, real IF) and 4 at random
       code phases and rates, random spacings and profiles. 1,000 epochs at random spacing (90 to
       400 samples), every record checked bit-exactly on all channels, no epoch dropped,
       ``EPOCH_NEXT`` and ``CH_STATUS`` read back. The first 500 records are taken open loop and
       the rest with PLL, FLL and DLL gains committed
     - UC1, R2
   * - visits
     - Channels started, stopped and started late at random while the others run, visit check per
       channel and sample, ``CH_LATE_START`` against the model and its W1C
     - invariant
   * - epoch_spacing
     - Schedules armed on a past sample (refused), one-shot index writes while armed (refused), a
       one-shot 10 samples after a periodic epoch (dropped), two schedules on one sample (one
       epoch), epochs exactly 32 samples apart (both taken), a full FIFO (third epoch dropped, 172
       words), a flush while a record is copied (``FLUSH_PENDING``, record discarded, next record
       whole), a pop while a flush waits (returns the older record's header), and flushes 3 to 6
       cycles after an epoch strobe (the FIFO must hold 0 or 86 words), with ``EPOCH_DROPPED`` and
       ``EPOCH_SEQUENCE``
     - R3
   * - restart
     - One channel at a time set idle a few cycles after the loop engine has taken its dump, then
       restarted on another PRN while the others run in closed loop, with periodic epochs and every
       record and dump checked
     - R1, S5
   * - pps
     - Edge cycle and residual of 60 edges at a period of about 3,000.37 cycles, ``PPS_EDGE``,
       ``PPS_RESIDUAL``, ``PPS_NEXT`` and ``SCHEDULED`` against the model, period and offset commits
       early in the period, inside the guard, with the low word before and the high word after the
       guard, late in a period with the new target already past (deferred), completing in the cycle
       before an edge, in the edge cycle and in the cycle after it, offsets that crowd the previous
       edge (refused), a period below width plus guard and an enable with such a period (refused),
       enable inside the guard (refused), width and guard writes while enabled
     - UC4, R6, S2
   * - events
     - Event stamps of isolated events, bursts merged within 64 cycles with their ``MERGED``
       counts, ``EVENT_MERGED``, overflow of the 8-entry FIFO with ``EVENT_DROPPED`` and
       ``INT_STATUS.EVENT_OVERFLOW``, the ``EVENT_LEVEL`` source at a threshold of 3 (held through a
       W1C while the FIFO is full, cleared by a W1C after the flush), flush, and pops of the empty
       FIFO
     - APB, events
   * - event_reset
     - ``i_event`` raised in each cycle from four cycles before the end of an eight-cycle reset to
       two cycles after it. A level first sampled high at or before the edge that ends the reset
       makes no entry, and a later one makes one entry stamped with its cycle, with ``EVENT_LEVEL``
       and ``EVENT_MERGED`` read after each release
     - reset, events
   * - interrupts
     - ``SAMPLE_OVERRUN`` set while disabled with ``o_irq`` low, enable, ``INT_PENDING``, W1C,
       ``o_irq`` in the cycle after a dropped strobe, ``LATE_START`` with ``CH_LATE_START``,
       ``EVENT`` and ``EPOCH_READY`` together, the ``MEAS_LEVEL`` level source that stays set while
       its condition holds, ``o_irq`` in the cycle of a PPS edge, and ``EPOCH_DROPPED``
     - APB, interrupts
   * - reset
     - ``i_rst_n`` asserted during an APB access phase, 40 cycles into the copy of a record taken
       with room in the FIFO, and during a PPS pulse, with ``o_pready``, ``o_pps`` and ``o_irq`` low throughout, then an APB access and a
       sample strobe in the first cycle after release, and a one-shot epoch whose stamp proves that
       strobe was sample 0
     - reset
   * - firmware_restart
     - Channel idle, measurement FIFO flush between records, a flush of an event FIFO that holds one
       entry (``EVENT_LEVEL`` before and after) and a data-bit FIFO flush, each alone while the others
       run, with records checked. The data-bit FIFO is empty in this test, and ``e2e.restart`` flushes
       it with bits waiting
     - reset
   * - reconfigure
     - Rates, profile and spacing commands on channel 5 and PPS offset commits while 16 channels
       run in closed loop and epochs are taken, starting 2 ms after the channels so that some are
       bit synced, visit check on every channel, records and dumps checked, epochs dropped by the
       FIFO room rule predicted
     - UC5, R5
   * - front_end
     - Complex format with a band-limited code, an IF step change, a change back to the real format
       and dropped strobes, checked through the dump sums of all channels and ``FE_OVERRUN_COUNT``
     - sample path
   * - init_start
     - Two TRACK channels started on generated satellites with no ``INIT_COMMIT`` and zero loop
       gains. Each START must hand ``mrl_loop`` one ``i_init`` in the cycle after the ``CMD_ISSUE``
       access, carrying the staged carrier and code steps and the tag ``CH_STATUS.TAG + 1``, which
       a probe bound into ``mrl_loop`` records. The first rate update of each run must then repeat
       those steps exactly (a run without them would start from a carrier step of 0), and the
       dumps of the next 3 ms are compared with the model
     - loop, commands
   * - init_commit_busy
     - 30 START and ``INIT_COMMIT`` pairs on one channel at a time, spread over the 5 strobe
       phases, with ``INIT_COMMIT`` completing 2 and 4 to 8 cycles after ``CMD_ISSUE`` (3 cannot be
       reached with the bench driver). The apply cycle is the strobe cycle of the START's apply
       sample plus 2. A write that completes before it must get PSLVERR and send no ``i_init``, and
       one that completes two or more cycles after it must be accepted and send the ``INIT_*`` steps
       with the new tag. In the apply cycle and the one after, only the init that is sent is
       checked. A second ``INIT_COMMIT`` with the slot free must be accepted
     - loop, commands
   * - pps_reenable
     - Width 1,000, guard 16 and a period of about 3,000.02 cycles. PPS is disabled 200 cycles into
       a pulse, then enabled again with ``PPS_START`` inside the pulse and on the end of the pulse
       plus the guard (both refused, ``SCHEDULED`` stays 0) and one cycle later (accepted). Every
       edge reported by ``INT_STATUS.PPS`` and ``PPS_EDGE`` over the next five periods must be a
       rising edge on ``o_pps`` in the cycle the model gives, and the counts must agree
     - R6
   * - handover_cmd_refusal
     - PRN 1 is searched in one 1,000 Hz bin around its Doppler with four non-coherent sums and
       phase 2 enabled, then handed over to channel 3. One 1 ms sum at 45 dB-Hz failed the ratio
       test in one of eight scenes (seed 5 alone), on the current and the earlier RTL alike. While ``HO_CH_STATUS.STATE`` is not 0, START, RATES, PROFILE and SPACING
       to the channel must be refused with PSLVERR and leave the handover running. IDLE must be
       accepted and leave the state 0 with outcome CANCELLED. Visit and dump checks are off in this
       test because the model does not follow a channel started by the handover unit
     - handover, commands
   * - hold_reset
     - Right after reset and before any ``_LO`` read, ``TIME_CYCLE_HI``, ``TIME_SAMPLE_HI``,
       ``EPOCH_NEXT_HI``, ``PPS_NEXT_HI``, ``PPS_NEXT_FRAC``, ``PPS_EDGE_HI`` and
       ``EVENT_STAMP_HI`` must read their reset value 0
     - APB
   * - counter_carry
     - The bench deposits a value 12 to 19 cycles below a carry of bit 31 into the cycle counter, and
       2 to 5 samples below it into the sample counter, and moves the model by the same step. Pairs of
       ``_LO`` and ``_HI`` reads run until past the carry, and every pair must equal the model's
       64-bit value in the first access cycle of the ``_LO`` read. At least one pair of each counter
       must have its ``_LO`` read before the carry and its ``_HI`` read after it. Then two events are
       stamped on each side of a cycle counter carry and popped, with ``EVENT_STAMP`` read low word
       first
     - APB, events
   * - data_bits_short, data_bits_long
     - Eight satellites at 45 to 48 dB-Hz, each started in track on channels 0 to 7 at a code epoch
       with the generator's code phase, carrier phase and rates, two channels on each loop profile.
       The profiles dump every 1, 2, 4 and 5 ms in data_bits_short and every 10, 20, 2 and 4 ms in
       data_bits_long, with the gains of ``close_loops`` and a bit-sync threshold and margin of 1.
       Each satellite's first bit edge falls on the channel's first ms boundary with a sign change,
       so every channel must align on bin 1 (``LOOP_CH_STATUS``). Every dump after bit sync must end
       on a multiple of its dump length, hold no bit edge of the generator (one sample of slack at
       each end) and end on the generator's ms of the bit. The one whole bit per channel that fits
       in 42 ms of signal must match, in sign and end sample, the bit that the specification's
       data-bit rule builds from the channel's dumps, end within one sample of the generator's bit
       edge, and carry the generator's bit through the carrier phase polarity. Every dump length
       must give at least one whole dump. The bits are popped only when all eight wait, with
       ``LOOP_BIT_FIFO_CONFIG`` at 8, so ``INT_STATUS.BIT_LEVEL`` must be set before the pops and
       clear after them and a W1C. With the stream then stopped, ``LOOP_CH_PROMPT_I`` and
       ``LOOP_CH_PROMPT_Q`` must hold the sums of each channel's last dump, and
       ``LOOP_CH_CARRIER_STEP`` and ``LOOP_CH_CODE_STEP`` the rates of its last update
     - data bits, invariant
   * - lock_lost
     - Four satellites at 45 to 48 dB-Hz are started in track on channels 0 to 3 as in the data-bit
       tests, with every profile at 1 ms dumps and the gains of ``close_loops``. The phase lock
       window is 10 dumps with declare and lose thresholds of 0.7 and 0.5 (Q15 22,938 and 16,384),
       and the C/N0 window is 5 pairs with 1.75 and 1.6 (Q15 57,344 and 52,429). ``LOOP_LOSE_CONFIG``
       must read back its value, and only ``LOCK_LOST`` is enabled in ``INT_ENABLE``. Both flags of
       every channel must be set within 20 ms of signal. Three ms later the satellite of channel 1
       is removed from the generator. ``o_irq`` must rise before the sample 21 ms after the removal
       (two phase lock windows and one dump), and then ``INT_STATUS.LOCK_LOST`` and
       ``CH_LOCK_LOST`` bit 1 must read 1. Both flags of channel 1 must be clear within 1 ms more. After a
       W1C of both registers they must read 0 with ``o_irq`` low, and 5 ms later the other channels
       must still hold both flags with no new loss. With the stream stopped, every dump is replayed
       through the lock detector arithmetic of the loop specification. The model must predict a fall
       only on channel 1, its first fall must lie within the same bound, and ``o_irq`` must rise no
       earlier than the pop of the deciding dump and at most 260 cycles after it. ``LOOP_CH_LOCK_SUM``,
       ``LOOP_CH_CN0_SUM`` and both flags of each channel must equal the model's last window. A
       ``CN0_SUM`` whose window holds a normalized prompt I of 0 is printed and not compared,
       because the specification does not define the sign of 0 in the power ratio
     - loss of lock, loop status
   * - lock_lost_defaults
     - The sky of lock_lost with the loop profiles and the lock detector settings left at their
       reset values, so the channels run open loop on the rates of their START and no loop register
       is written. The three lock registers must read the reset values of the loop register
       section, which must give windows of at least 2 and lose thresholds above 0 and below the
       declare thresholds. The satellite of channel 2 is removed half a millisecond after the dump
       that closes its first phase lock window. Both flags of every channel must be set once each
       channel has closed its first C/N0 window, and ``o_irq`` (``LOCK_LOST`` only) must rise
       before the end of channel 2's second C/N0 window, with ``CH_LOCK_LOST`` then reading bit 2
       alone. The model replay, the bound on the first fall, the ``o_irq`` timing and the status
       words are checked as in lock_lost
     - loss of lock, reset
   * - lock_lost_profiles
     - The sky of lock_lost with profiles of 1, 2, 1 and 20 ms and the gains of ``close_loops``.
       Every dump closes its own phase lock window (window 1, thresholds 0.7 and 0.5), and the
       C/N0 window is 5 pairs with 1.75 and 1.6. Channels 0 and 3 run on the 20 ms profile, so
       after bit sync their windows restart on an 18 ms dump and again on the first 20 ms dump.
       Channel 1 starts on profile 0 and gets a PROFILE command to the 2 ms profile once it is bit
       synced, which applies at its next bit edge. The carrier of channel 0's satellite is turned
       by a quarter cycle right after that edge, and channel 1's satellite is removed 3 ms after
       it. Before the edge, every carrier flag and the code flags of channels 1 and 2 must be set.
       Before the first 20 ms dumps end, ``CH_LOCK_LOST`` must read bit 1 alone with
       ``INT_STATUS.LOCK_LOST`` and ``o_irq`` set, and after them bits 0 and 1, with the carrier
       flag of channel 0 clear and those of channels 2 and 3 set. In the model replay, only
       channels 0 and 1 may lose lock, channel 0 first with a 20 ms dump of profile 3 after the
       turn, and channel 1 first with a 2 ms dump of profile 1 after the removal. The status words
       of every channel must equal the model
     - loss of lock, profiles
   * - reg_reset
     - Four channels are started in track, a measurement record and an event entry are left in their
       FIFOs, every plain read-write register is written with a seeded pattern, PPS is enabled, a PPS
       period committed and both epoch schedules armed (80 registers then read other than their reset
       value in the last run). After a reset in this traffic, every register of the interface specification is read
       through its header offset, each channel and profile copy included: the value of its table, 0 for the write-only
       registers, the dump length of 1 in every profile, the lock detector settings of the loop
       register section, 0 in every acquisition register, 0x30 in ``HO_STATUS``, and
       ``TIME_CYCLE_LO`` equal to its access cycle
     - APB, reset
   * - reg_readback
     - Every plain read-write register written with all ones, all zeros, two fixed patterns and two
       seeded random patterns (with the address folded into the last four), all of them written
       before any is read back, so an aliased address shows. Each must read back its specified bits
       and 0 in the rest. W1C registers written with ones must read 0, and write-only registers
       must read 0. ``EPOCH_CONTROL`` is armed, read back and disarmed, with ``EPOCH_NEXT`` equal to
       the first index and one-shot index writes refused while armed. The PPS period must read the
       committed value and not the shadow, a period below the width plus the guard must be refused,
       an enable with a start inside the guard must be refused, ``PPS_WIDTH`` and ``PPS_GUARD``
       writes must be refused while enabled, an applied offset of 3.5 cycles must move
       ``PPS_NEXT`` and ``PPS_NEXT_FRAC`` and leave ``PPS_OFFSET`` at 0, and an offset committed
       inside the guard must read back as pending
     - APB, PPS
   * - reg_refusal
     - With every read-write register away from its reset value, a write of ones to every
       read-only register, three partial strobe patterns on every writable register (the start bits
       set in the write-only ones), and a read and a write of every word address that no register
       occupies (750, the reserved region and the last word of each loop channel window included)
       must each give PSLVERR and, for reads, data 0. Every readable register must then read as
       before
     - APB
   * - reg_refusal_traffic
     - Four satellites tracked in closed loop as in lock_lost, with 5-dump lock windows, PPS edges
       about every 3,000 cycles and a periodic epoch every 2,000 samples. Once both flags of every
       channel are set, six rounds repeat the refusals of reg_refusal (writes to every read-only
       register, one partial strobe pattern per round on every writable register, a read and a
       write of every unmapped word), commands with opcodes 0, 6 and 7, a START to a running
       channel, an epoch period of 31, a one-shot arm on a past index, a period commit below the
       width plus the guard, an offset commit that crowds the previous edge, and ``PPS_WIDTH`` and
       ``PPS_GUARD`` writes while enabled. Each must give PSLVERR. After every round, every
       read-write register and the counters, status words and loss bits that this traffic leaves
       alone must read as before. Visits, dumps, records, commands and ``o_pps`` are checked
       against the model throughout, both flags of every channel must still be set at the end,
       and every PPS edge of the model must appear at the pin
     - APB, PPS, invariant
   * - reg_wait_states
     - ``o_pready`` in the access cycle of the APB table for a read of every register (second cycle,
       third for ``MEAS_DATA``, empty and with 86 words of a record), a write of every read-write and
       W1C register, refused writes to read-only, unmapped and sub-word targets (first cycle),
       refused reads of unmapped words (second cycle), the shadow writes of the PPS low words, and
       ``HO_REQUEST`` with ``START`` set long after ``HO_TARGET`` (first cycle) and right after it
       (second cycle). ``o_pslverr`` only with ``o_pready`` is checked in every cycle of every test
     - APB
   * - reg_pps_commit_wait
     - ``o_pready`` in the third access cycle (two wait states) for writes of ``PPS_PERIOD_HI`` and
       ``PPS_OFFSET_HI``, accepted and refused, with PPS disabled and enabled
     - APB, PPS
   * - pps_commit_beside_pulse
     - Width 20, guard 16 and a period of 300.25 cycles. An offset commit that completes in an edge
       cycle c, in c + 1 or in c + 2 moves the next target to 36 + δ cycles after the previous one,
       for δ from 0 to 1.75 cycles in steps of 0.25 (24 commits). Every commit must be accepted,
       the next rise of ``o_pps`` must come in the cycle that the model gives, at least 36 cycles
       after c, and ``PPS_NEXT``, ``PPS_EDGE``, ``PPS_RESIDUAL`` and ``SCHEDULED`` must equal the
       model. Then the width is set to 1,000, PPS is disabled 100 cycles into a pulse and enabled
       again with its first edge 217 cycles after the pulse's last high cycle. While that pulse is
       still high, commits that move the edge into the pulse or to G − 1, G or G + 1 cycles after its
       last high cycle must be refused, and one that moves the target one 2^-16 cycle past G + 1
       cycles after that cycle (edge G + 2 cycles after it, residual 0xFFFF) must be accepted, with
       the rise of ``o_pps`` in that cycle
     - PPS
   * - reset_strobe
     - Four channels run in track at random rates with strobes one in five. ``i_rst_n`` is pulled low
       1, 2 or 3 cycles after an accepted strobe and held for 1 to 6 cycles (18 resets), and the
       bench drives a strobe in cycle 0 after each. ``TIME_SAMPLE_LO`` read in cycle 4 must count
       that strobe alone, ``TIME_CYCLE_LO`` must equal its access cycle and ``FE_OVERRUN_COUNT``
       must read 0. Four channels are then started again, and a one-shot epoch on sample 60 must
       carry stamp 300 and match the model in every word. No RTL assertion may fire, so a fired one
       fails the test. The test comes second to last in the list, before reset_read, because such a
       failure ends the run
     - reset
   * - reset_read
     - Four satellites at 45 dB-Hz are tracked in closed loop on channels 0, 6, 9 and 15 with 1 ms
       dumps and lock windows of one dump. For each reset of 1 to 6 cycles, 14 reads are each placed
       across the end of a reset of their own: the setup phase in the last cycle in which
       ``i_rst_n`` is low, and the access phase from the next cycle, with ``i_psel`` and
       ``i_penable`` held until ``o_pready``. Two of the 14 are loop status words, taken so that
       every item and every tracked channel comes up over the six lengths, and each must read
       non-zero before its reset. The other twelve cover every region of the map, with
       ``MEAS_DATA`` at every length, and one unmapped word. Before each reset the bench moves the
       registers away from their reset values (``SCRATCH`` and the settings written, a record and a
       merged event entry waiting, PPS enabled, both epoch schedules armed, ``o_irq`` high, and for
       single reads a search running, dropped strobes or the complex format), and every read whose
       register can be moved must first read other than its reset value. In every reset cycle ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_pps`` and
       ``o_prdata`` must be low. Each read must complete in cycle 0 (cycle 1 for ``MEAS_DATA``) with
       the reset value of the register model, and with PSLVERR for the unmapped word only. The
       register is then read again, the front end, the loops and the channels are set up again, and
       a one-shot record must match the model. Dumps and visits are checked throughout, and no RTL
       assertion may fire. The test is the last of the list, because such a failure ends the run
     - reset, APB

Register header check
=====================

``make lint`` runs ``scripts/check_regs.py``, which reads the register tables and the numbers stated
in the text of the interface specification and compares them with ``include/mrl_regs.h``. It checks
every offset and indexed macro, every field mask and shift, every reset value that the header
carries, the interrupt bits, the record layout, the enumerations and the stated sizes. A field
without a name, or named like its register, may be defined as ``MRL_<NAME>_MASK``. A header line that
it cannot parse, a table row it cannot read and a header name that no table or stated number covers
are failures. A difference that is listed in the known issues under its ``regs.<name>`` is reported
and does not fail the run.

Cover points
============

Every cover point is one bin of the covergroup ``cp_test_plan`` in ``mrl_cover_pkg``. The benches
sample a bin when they see its situation, either at the pins and the ``mrl_corr`` ports named in the
interface specification, or in the reference model while it judges the stimulus. A judgement of the
model counts only because the same test compares the design's answer with the model's (PSLVERR,
edge cycle, record, dropped count). ``make coverage`` reads the bins from the coverage data, and
each bench prints a ``cover:`` line when a bin is hit for the first time.

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Cover point
     - Bin
     - Sampled when
     - Test
   * - Late start
     - ``late_start``
     - ``o_late_start`` of ``mrl_corr`` pulses
     - visits
   * - IDLE replacing a waiting command
     - ``idle_replaces_waiting``
     - ``CMD_IDLE`` reaches ``i_cmd`` of a channel whose ``o_cmd_busy`` is high, outside a strobe cycle
     - registers
   * - Busy slot refusal
     - ``busy_slot_refusal``
     - START, RATES, PROFILE or SPACING gets PSLVERR while the channel's ``o_cmd_busy`` is high
     - registers
   * - Epochs on one sample
     - ``epochs_on_one_sample``
     - periodic and one-shot epochs due on the same sample
     - epoch_spacing
   * - Epoch at exactly 32 samples
     - ``epoch_at_32``
     - epoch taken 32 samples after the last taken one
     - epoch_spacing
   * - Epoch below 32 samples
     - ``epoch_below_32``
     - epoch dropped for the minimum spacing
     - epoch_spacing
   * - FIFO room rule
     - ``fifo_room_rule``
     - epoch dropped for lack of FIFO room
     - epoch_spacing
   * - Flush during a copy
     - ``flush_during_copy``
     - ``FLUSH`` written in cycles b + 6 to b + 91
     - epoch_spacing
   * - Flush between records
     - ``flush_between_records``
     - ``FLUSH`` written outside every copy window
     - firmware_restart
   * - Flush next to an epoch strobe
     - ``flush_near_strobe``
     - ``FLUSH`` written 3 to 6 cycles after b
     - epoch_spacing
   * - Pop while a flush waits
     - ``pop_while_flush_waits``
     - ``MEAS_DATA`` access while a flush written during a copy still waits
     - epoch_spacing
   * - PPS commit around an edge
     - ``pps_commit_around_edge``
     - high word completing in cycle c - 1, c or c + 1 of an edge in cycle c
     - pps
   * - PPS commit deferred by the guard
     - ``pps_commit_deferred``
     - accepted commit with the target already within the guard
     - pps
   * - PPS commit with target in past
     - ``pps_commit_target_past``
     - accepted commit whose new target would fall within the guard
     - pps
   * - PPS offset refused
     - ``pps_offset_refused``
     - offset commit refused while PPS is enabled
     - pps
   * - Event merge
     - ``event_merge``
     - event merged into the open entry
     - events
   * - Event FIFO overflow
     - ``event_fifo_overflow``
     - entry dropped by a full event FIFO
     - events
   * - Dump in service at idle
     - ``dump_in_service_at_idle``
     - ``o_went_idle`` between a loop pop of the channel and its update, within 256 cycles
     - restart
   * - Reset in an access phase
     - ``reset_in_access``
     - ``i_rst_n`` low with ``i_psel`` and ``i_penable`` high
     - reset
   * - Reset during a record copy
     - ``reset_during_copy``
     - ``i_rst_n`` falls while ``o_latch_busy`` of ``mrl_corr`` is high
     - reset
   * - Reset during a PPS pulse
     - ``reset_during_pulse``
     - ``i_rst_n`` falls while ``o_pps`` is high
     - reset
   * - Access and strobe in cycle 0
     - ``access_and_strobe_in_cycle_0``
     - setup phase and ``i_sample_valid`` in the first cycle after release
     - reset

Here b is the baseband strobe cycle of a taken epoch, whose record the interface specification places
in cycles b + 6 to b + 91.

Results
=======

The last run of ``make test-top`` with the default seed gave these numbers. The simulation took
233 seconds of processor time and 234 seconds of wall time on a shared 8-core machine, after a
rebuild of the bench. The two data-bit tests take 70 to 80 seconds of processor time each. Other seeds were not run after the
data-bit tests were added.

==================== ====== ======= ========= ======= ===== ======================= ===========
Test                 Result Checks  Visits    Records Dumps Loop updates (align)    Cycles
==================== ====== ======= ========= ======= ===== ======================= ===========
registers            PASS       211         7       0     0 0 (0)                           662
measure              PASS   201,090 3,342,046   1,000   156 156 (6)                   1,053,725
visits               PASS         4    41,416       0     0 0 (0)                        22,904
epoch_spacing        PASS     1,673    65,357       9     0 0 (0)                        23,709
restart              PASS    25,331   531,838     139    31 20 (1)                      176,742
pps                  PASS       445         4       0     0 0 (0)                       195,458
events               PASS        56         0       0     0 0 (0)                         2,924
interrupts           PASS        30         0       0     0 0 (0)                         2,003
reset                PASS       995    37,377       5     0 0 (0)                        39,992
firmware_restart     PASS     1,285    53,041       7     0 0 (0)                        22,324
reconfigure          PASS     9,114   925,755      48    48 48 (7)                      293,907
front_end            PASS        72 1,350,918       0    69 69 (16)                     426,559
init_start           PASS        61    98,379       0     6 5 (0)                       253,838
init_commit_busy     PASS       167         0       0     0 0 (0)                         2,472
pps_reenable         PASS        24         0       0     0 0 (0)                        14,247
handover_cmd_refusal PASS        14         0       0     0 0 (0)                       112,200
data_bits_short      PASS       755 5,482,839       0   174 174 (8)                   3,440,345
data_bits_long       PASS       435 5,482,746       0    94 94 (8)                    3,440,345
lock_lost            PASS       137 1,636,499       0    98 98 (4)                    2,057,138
lock_lost_defaults   PASS       202 2,717,922       0   164 168 (4)                   3,408,906
lock_lost_profiles   PASS       120 2,718,283       0    82 86 (4)                     3,409,375
reg_reset            PASS       887     4,014       0     0 0 (0)                        10,460
reg_readback         PASS     1,352         0       0     0 0 (0)                        20,503
reg_refusal          PASS     3,591         0       0     0 0 (0)                         6,394
reg_refusal_traffic  PASS    18,389   598,224       9    36 40 (4)                       757,036
reg_wait_states      PASS     1,086         0       0     0 0 (0)                         2,306
reg_pps_commit_wait  PASS        14         0       0     0 0 (0)                            32
==================== ====== ======= ========= ======= ===== ======================= ===========

The lock_lost row comes from a later run of ``make test-top`` with the default seed, in which every
test passed in 352 seconds of processor time. The other rows were not refreshed from that run. Run
alone (``make test-top TOP_TESTS=lock_lost``), the test draws other satellites and takes about 2.9
million cycles and 80 to 90 seconds of processor time.

The rows of lock_lost_defaults, lock_lost_profiles, reg_reset, reg_refusal and reg_refusal_traffic
come from a later run of ``make test-top BUILD_JOBS=2`` with the default seed and the bench already
built, in which all 29 tests passed in 851 seconds of processor time and 955 seconds of wall time on
a machine loaded by other jobs. In that run reg_reset found 87 registers other than their reset
value before its reset. lock_lost_defaults and lock_lost_profiles take about 3.4 million cycles
each, and each took about 157 s of processor time when the bench binary ran it alone
(``+test=lock_lost_defaults``, as ``make test-top TOP_TESTS=lock_lost_defaults`` does).

The other ``reg_`` rows come from an earlier run of ``make test-top BUILD_JOBS=2`` with the default
seed and the bench already built, in which the 21 tests above passed again, in 358 seconds of
processor time and 428 seconds of wall time. The four passing ``reg_`` tests also passed alone with
seeds 1, 77 and 4242. ``reg_pps_commit_wait`` times a commit by the APB table of the interface
specification.

When the PPS commit got its second wait state and its registered refusal, ``make test-top
BUILD_JOBS=1`` with the default seed passed all 26 tests in 507 seconds of processor time for the
simulation. In that run ``pps`` made 452 checks in 232,956 cycles and ``reg_pps_commit_wait`` 14
checks in 36 cycles. The table above was not refreshed from it.

Limits
======

The product has no way to preload the 64-bit counters, so ``counter_carry`` reaches a carry of bit 31
by a hierarchical deposit from the bench (``mrl_time_deposit``, bound into ``mrl_time_base``). Only
the cycle and sample counters and the event stamps taken from the cycle counter are carried this
way. ``EPOCH_NEXT``, ``PPS_NEXT`` and ``PPS_EDGE`` are read only far from a carry.

The loop gains of the closed-loop tests are small values chosen to move the rates, not a tuned
design, so the tests check that every NCO phase follows the updates bit-exactly. Only the three
lock tests and reg_refusal_traffic check that channels hold lock, for 10 to 42 ms of signal, and
only lock_lost_profiles does so on 2 ms and 20 ms dumps. Tracking quality is measured by the loop
unit bench. Apart from handover_cmd_refusal, the tests start every channel in track mode, so
acquire-mode dumps and the handover unit are left to the end-to-end bench.

No top-level test overflows the data-bit FIFO, because no sample-level run within the limit of
60 ms of signal can. A channel counts a sign change from its second dump on, which ends about 1 ms
after its start, and its alignment applies at the first ms boundary at least 1,024 samples later,
so the earliest whole bit opens about 2 ms after the start. Whole bits then end every 20 ms, and the
third one 62 ms after the start at the earliest. Each of the 16 channels can therefore push at
most two bits, and a channel on a real satellite, whose bit edges are the satellite's, only one.
32 bits fill the 32 entries without a drop, so the 33rd push that would count in
``LOOP_BIT_FIFO_DROPPED`` and set ``INT_STATUS.BIT_OVERFLOW`` never comes. The loop bench checks
the overflow at the ports of ``mrl_loop`` (``loop.bit_fifo``).

Unit and block benches
======================

The correlator and FFT unit benches are described in the Verification sections of the Correlator and
FFT design documents. ``make test`` runs both. The sections below describe the loop, handover,
acquisition and end-to-end benches.

Tracking loop unit tests
========================

The loop bench (``dv/loop``) closes the carrier and code loops of ``mrl_loop`` around a model of
the correlator. For every running channel the bench keeps the correlator state (code and carrier
NCOs, chip and ms counters, ``ms_in_bit``, ``bit_count``, run tag, profile, spacing and the update
slots) under the correlator's sample-processing and dump rules, together with a true satellite
signal (code phase, carrier phase and Doppler, data bits and C/N0). From the two it forms the E,
P and L sums that ``mrl_corr`` would dump, presents them in the track mailboxes, and applies the
loop's ``UPD_RATES`` at ``apply_index`` and ``UPD_ALIGN`` at the first ms boundary at or after
``apply_index``. A reference model of the loop arithmetic, written from the specification
*Tracking loop arithmetic* alone, predicts every update, lock flag, lock-lost pulse, status word
and data bit, and the scoreboard compares them with the design in every cycle. The bench makes a status
read in about every second cycle, half of them of the channel in service, and checks the answer
from the next cycle until the next read.

You run the whole suite with ``make test-loop``. It builds into ``build/loop`` and runs each test
as its own simulation, two at a time, with a log per test in ``build/loop/<test>.log``. You can
run one test with ``build/loop/obj/Vloop_tb +test=<name>``. ``+trace=<channel>`` prints the pops,
updates, inits, idle pulses, lock flags and status changes of one channel, and ``+reports=<n>``
raises the number of scoreboard errors printed (10 by default).

Correlation-sum model
---------------------

The sums are computed in closed form rather than sample by sample. Between two events (a ms
boundary, a rate change at an apply index, or a data-bit edge of the signal) the code and carrier
phase errors change linearly, so the prompt sum of a segment of n samples is

``64 * a * b * R(tau) * sin(pi * df * n) / sin(pi * df) * exp(j * 2 * pi * phi)``

with ``a`` the wiped signal amplitude per sample, ``b`` the data symbol, ``R`` the triangular code
correlation at the mid-segment code error ``tau``, ``df`` the carrier error in cycles per sample
and ``phi`` the mid-segment carrier phase error. The early and late sums use ``R(tau - d/2)`` and
``R(tau + d/2)``, where d is the early-to-late spacing. Dump boundaries, ``sample_index``,
``length_ms``, ``ms_in_bit`` and ``bit_count`` come from an exact integer model of the code NCO,
so they fall on the samples that ``mrl_corr`` would choose.

Noise is added once per dump from the bench's own seeded generator (xoshiro256** and
Box-Muller). Each component of each sum has a standard deviation of ``64 * 6.78 * sqrt(N)`` for
a dump of N samples, where 6.78 is the wiped noise per sample of a 2-bit real-IF stream after both
sine tables. E, P and L noise is correlated as the replicas overlap, with coefficient ``1 - d/2``
between the prompt and either side and ``1 - d`` between early and late. The signal amplitude is
``a = 6.78 * sqrt(2 * C/N0 / 16.368e6)``, so C/N0 is the ratio seen at the correlator sums and
already includes any quantization loss. The model leaves out the phase steps of the eight-entry
sine table, front-end filtering and code cross-correlation.

Thermal-noise formulas
----------------------

The carrier target is the Costas PLL thermal noise of Kaplan and Hegarty, *Understanding GPS:
Principles and Applications*, 2nd edition, Section 5.6.1, written in radians:

``sigma_PLL = sqrt(Bn / (C/N0) * (1 + 1 / (2 * T * C/N0)))``

The code target is the DLL thermal noise of the same book, Section 5.6.3, equation (5.23), for a
non-coherent early-minus-late power discriminator in the wide front-end case
(``D >= pi * Rc / Bfe``), in chips:

``sigma_DLL = sqrt(Bn / (2 * C/N0) * D * (1 + 2 / (T * C/N0 * (2 - D))))``

Here Bn is the loop noise bandwidth in Hz, C/N0 is a ratio (not dB-Hz), T is the dump length in
seconds and D is the early-to-late spacing in chips (0.5, 0.25 or 0.1). The design measures the
carrier phase with the CORDIC arctangent of ``(|IP|, sgn(IP) * QP)`` and the code phase with the
normalized envelope discriminator ``(|E| - |L|) / (|E| + |L|)`` scaled by ``(2 - D) / 2``. For
small errors this discriminator has the same thermal term as the power discriminator of equation
(5.23), and only its squaring loss differs. At T = 5 ms and 35 dB-Hz the squaring-loss factor of
(5.23) raises sigma by 4 % at most, so the difference is well inside the tolerance.

The bench sets the bandwidth through the profile gains. The PLL is second order with
``omega0 = Bn / 0.53`` and ``a2 = 1.414``, so ``pll_c0 = 1.414 * omega0 * 2^16 / 16.368e6`` and
``pll_c1 = omega0^2 * 1e-3 * 2^16 / 16.368e6``. The DLL is first order and carrier aided, with
``dll_c0 = 4 * Bn * 2^17 / 16.368e6``. The FLL is off. Each gain is stored with the largest shift
that keeps its mantissa within 16 bits.

Jitter test
-----------

The jitter test (``loop.jitter``) runs nine channels at once, one for each pair of C/N0 (35, 40
and 45 dB-Hz) and spacing (0.5, 0.25 and 0.1 chip), on one profile with 5 ms dumps, a 10 Hz PLL
and a 5 Hz DLL. Each channel starts 2 Hz and 0.02 chip off, finds bit sync on 1 ms dumps, and
settles for 1.5 s of signal. Then 20 s of signal (4,000 dumps of 5 ms per channel) are measured.
The jitter of a dump is the mean, over its samples, of the true phase minus the NCO phase, for the
carrier in radians and for the code in chips. Sigma is taken over all full-length dumps of the
measured interval.

The test passes when every measured sigma lies within 25 % of its formula, no lock is lost after
the settling time, and every update reaches the channel before its apply index. The run with the
bench's fixed seed gave the ratios below (measured sigma over formula).

============ ========== ============== ==============
C/N0 (dB-Hz) D (chip)   Carrier ratio  Code ratio
============ ========== ============== ==============
35           0.5        1.074          1.051
35           0.25       1.053          1.002
35           0.1        1.049          1.025
40           0.5        1.047          1.001
40           0.25       1.075          0.932
40           0.1        1.093          1.025
45           0.5        1.042          1.025
45           0.25       1.062          0.963
45           0.1        1.088          1.025
============ ========== ============== ==============

To judge the confidence, the test was also run with four other seeds (``+seed=2`` to ``+seed=5``).
Over the 45 values of each kind, the carrier ratio has a mean of 1.073 and a standard deviation of
0.038 (largest 1.206), and the code ratio a mean of 1.023 and a standard deviation of 0.035. The
nearest limit is therefore 4.7 standard deviations from the mean carrier ratio and 6.5 from the
mean code ratio, so a correct design fails a fresh noise draw with a probability of the order of
1e-5. A 2 Hz DLL gave a code spread of about 0.05, which is why the test uses 5 Hz.

The same nine conditions run first through floating-point loops on the same sum model
(``loop.model_calibration``). Over 30 seeds those loops give a mean carrier ratio of about 1.08
and a mean code ratio of about 1.02, which shows that the noise model and the formulas agree
before the design is involved. The carrier excess of 5 % to 10 % in both is expected from the
discrete loop at ``Bn * T = 0.05`` and the update delay of 1,024 samples.

Other tests
-----------

Every test runs with the scoreboard on, so each dump served in any test is checked bit-exactly.

==================== ==========================================================================
Test                 What it checks
==================== ==========================================================================
model_calibration    The sum model and the formulas agree through floating-point loops.
random               16 channels for 2 s of signal with random profiles (orders 1 to 3, FLL
                     on and off, DLL order 1 and 2, dump lengths 1 to 20 ms), random lock,
                     C/N0 and bit-sync settings, C/N0 from 25 to 55 dB-Hz, random profile and
                     spacing changes, idle and restart, flushes and pops. About 2 % of dumps
                     carry edge values (zero sums, the most negative sum, equal early and late
                     sums, spacing value 3). Some restarts get an init with a stale tag, which
                     must never be used, or an init at the extreme rates, which drives the
                     64-bit integrators and the 32-bit rates into their clamps.
random_seed2,        The random test again with every random stream restarted from seed 2 or 4,
random_seed4         as ``+seed`` does. The default seed reaches too few clamps, so each of these
                     runs fails unless it clamps at least one 64-bit integrator and one 32-bit
                     rate.
bitsync              For dump lengths 1, 2, 4, 5, 10 and 20 ms: the alignment lands on the bin
                     of the signal's bit edge, after alignment no dump covers more than 16
                     samples of a second data bit, and at least 50 data bits per length match
                     the signal's bits (one sign ambiguity per run) with end sample indices
                     within 16 samples of the signal's edges. Each of the six alignments must
                     follow a rate update that matches the model.
bitsync_saturation   Alternating data at 33 dB-Hz with a threshold and margin of 255, so the
                     edge bin reaches 255 without alignment and must stay there while noise
                     fills the other bins.
lock_hysteresis      One channel whose prompt sums are replaced by blocks of five dumps at 20
                     and 24 degrees of phase error, with one-dump windows and the declare
                     thresholds half-way between the two ratios. In 400 dumps each lock flag
                     may rise once and must never fall, and no lock-lost pulse may come. Then
                     20 dumps at 35 degrees must clear both flags.
profile_change       Four channels locked at 42 dB-Hz. One moves from 1 ms to 20 ms dumps at
                     ms 1 of a bit and back at ms 13, and another moves to a third-order
                     profile at ms 7. No lock is lost on any channel.
idle_restart         A channel goes idle in the cycle after the engine selects it (no pop may
                     follow), one cycle after a pop, in the commit cycle, and in the cycle of
                     the update (the update is sent with the stale tag and dropped). It then
                     restarts on a signal with another bit phase, and each new run must align
                     on its own bit edge with no state of the old run.
bit_fifo             The FIFO fills to 32 entries without pops, the newest bits are dropped
                     with one overflow pulse each, pops of an empty FIFO change nothing, and a
                     flush in the cycle of a push keeps that push.
reset                16 channels dump together, and reset is asserted 300 cycles into the
                     burst with a dump in service. In the first cycle after reset, inits, a
                     status read, a bit pop and 13 pending dumps arrive. An init driven
                     during reset must be ignored, and every other channel locks again.
service_bound        16 dumps on the same sample, in real time for 30 ms. Each dump is served
                     within 256 cycles of its pop, each wait from mailbox to update stays
                     within 4,096 cycles, and every update arrives before its apply index.
jitter               Use case 3, described above.
==================== ==========================================================================

The last service-bound run (``make test-loop``) measured at most 184 cycles from a pop to its update
and at most 3,253 cycles from a mailbox to its update.

The suite needs about 140 s of processor time, which ``make test-loop`` spreads over two
simulations at a time. The jitter test takes about 40 s, random 30 s, idle_restart and
service_bound 15 s each, profile_change 12 s, reset 7 s, bitsync and bitsync_saturation 5 s each
and the rest under 2 s. The Verilator build comes on top of this. These times were measured before
the two seeded runs were added. In a ``make test-loop`` run, the three random runs clamped 10, 48
and 266 integrators and 0, 34 and 73 rates. Each of them, run alone from the binary of that target
on a loaded machine, took 52 s, 33 s and 37 s of processor time.

Handover unit tests
===================

The handover bench (``dv/ffe``) places ``mrl_ffe`` among models of the units it talks to. The bench
plays ``mrl_acq`` on the result port (the entry of ``o_result_prn`` one cycle later), the register
block on the request (``i_request`` is gated by the live ``o_refusal`` as the ``HO_REQUEST`` write
is), ``mrl_time`` on the sample strobe, and ``mrl_corr`` on the command, update, mailbox and status
ports. The correlator model keeps the command slot, the rate slot, the run tag, the mailbox and the
code NCO of every channel under the correlator rules, and it shows a pending dump
``6 + ch / 4`` cycles after the strobe of its last sample, with ``o_went_idle`` and
``o_late_start`` one cycle after the strobe that applies the command.

A reference model written from the interface specification (*Fine frequency and handover*)
predicts every start command, every update and starting rate, the power test, the refusal of
every request and the status of every channel. The scoreboard compares them with the design in
every cycle where the specification fixes the cycle, and within the stated bound otherwise
(start command within 211 cycles of the request, update or weak idle within 2,000 cycles of the
fifth sum, ``o_failed`` within 4 cycles of a late start). Every pending mailbox must be popped
before the next dump of its channel arrives, and a pop must not pass over a channel that has been
pending for 3 cycles or more and lies earlier in the round-robin order.

You run the suite with ``make test-ffe``. It builds into ``build/ffe`` and runs each test as its
own simulation, two at a time, with a log per test in ``build/ffe/<test>.log``. You can run one
test with ``build/ffe/obj/Vffe_tb +test=<name>``.

Prompt sum model
----------------

The prompt, early and late sums of each 1 ms dump are computed in closed form. The bench knows the
satellite's code epoch, code rate, carrier frequency, carrier phase and data bit edge, and the
channel's commanded code phase, code step and carrier step. Over a dump the carrier error is
constant, so the sum of N samples is a geometric series of the residual phasor, scaled by the
triangular code correlation at the mid-dump code error and split at the bit edge when the edge
falls inside the dump. Dump boundaries and ``sample_index`` come from an exact integer model of
the code NCO, so they fall on the samples that ``mrl_corr`` would choose.

Noise is drawn per dump from the bench's own seeded generator (xorshift64* and Box-Muller). Each
component has a standard deviation of ``427 * sqrt(N)``, which is the wiped noise of a 2-bit
real-IF sample (about 6.67) times the replica amplitude of 64. The signal amplitude makes the
1 ms prompt SNR ``A^2 / (2 sigma^2)`` equal to ``C/N0 * 1 ms``, so C/N0 is the ratio seen at the
sums and already includes any quantization loss. The early and late noise is drawn independently
of the prompt noise, which does not matter here because the unit uses the prompt sums only.

The acquisition entry of a trial is built from the true code epoch. The peak index is the nearest
2.048 Msps sample, and ``peak``, ``peak_before`` and ``peak_after`` are the squared values of a
noise-free correlation triangle of 2.002 samples half width at the three indices. The frequency
is the true Doppler minus a residual.

Use case 3 trials
-----------------

Each trial draws a Doppler in +-5 kHz, a residual in +-100 Hz (0.1 of a 1 kHz step), a code epoch
anywhere in the 1 ms period, a snapshot 20,000 to 670,000 samples before the request, a random
carrier phase and a data bit edge on a random one of the next 20 epochs. Sixteen channels run at
once, with H = 1,024 and a power threshold of 0. A trial passes when the outcome is DONE and the
refined carrier step is within 20 Hz of the true Doppler. Sample indices start at 2^33 + 2^30 after
reset to cover wide index arithmetic.

============ ====== ==================== ========= ========= =========================
C/N0 (dB-Hz) Trials Within 20 Hz         RMS error Worst     Test
============ ====== ==================== ========= ========= =========================
42           100    94                   9.5 Hz    23.7 Hz   ``handover_rate`` (fails)
35           100    45                   54.2 Hz   156.4 Hz  ``sweep_low``
38           100    88                   18.2 Hz   119.7 Hz  ``sweep_low``
40           100    89                   12.4 Hz   32.9 Hz   ``sweep_high``
45           100    100                  5.9 Hz    18.8 Hz   ``sweep_high``
============ ====== ==================== ========= ========= =========================

The target of at least 95 of 100 trials at 42 dB-Hz is missed by one trial with the fixed seed.
Every start command and update in these runs matched the model bit for bit, and the prompt
correlation after the start was at least 0.997 in every trial, so the miss is the spread of the
estimator itself. Five 1 ms sums with weights 2, 3, 3, 2 give a standard deviation of about
8.9 Hz at 42 dB-Hz, and 20 Hz is then 2.25 sigma, so about 2.5 of 100 trials are expected to
miss it and six or more misses happen in roughly one run in twenty. A second attempt looked for
bias and rounding in the fixed-point path: the mean error is −0.07 Hz, and a floating-point
estimate from the same five sums (phases by ``atan2``, the same median flip and weights) also puts
94 of 100 within 20 Hz, so the arithmetic loses nothing that could be recovered. ``sweep_low`` and
``sweep_high`` report their figures and fail only on a scoreboard error.

Handover statistics
-------------------

``make test-ffe-stats`` runs ``handover_rate`` as it stands and, beside it, ``handover_stats``, which
runs 1,000 trials of the same kind at 42 dB-Hz with seeds drawn fresh for every run. The seed is
printed, and ``FFE_STATS_SEED=<seed>`` repeats a run exactly. The target is not part of
``make test`` and takes about 16 minutes. Every trial is checked against the reference model as in
the other tests. ``dv/ffe/handover_stats.py`` then prints each rate within 20 Hz with its 95%
Wilson interval, and it fails when a figure is missing from a log.

The model also refines the five sums of every trial in a second way, which is not built. It takes
the products P(k+1) conj(P(k)) of the clipped prompts, negates each one whose phase difference the
median rule moves by half a cycle, sums them with the weights 2, 3, 3, 2 and takes the CORDIC phase
of the sum, shifted down to 34 bits. Ten times that phase goes through the same rounding and scale
as W (``product_phase`` in ``ffe_model.svh``). The summary counts the trials that only one of the two
estimates puts within 20 Hz and gives the exact McNemar p-value of that split.

============================ ============ ============= ========= ========= =========================
Estimate                     Within 20 Hz 95% interval  RMS error Worst     Run
============================ ============ ============= ========= ========= =========================
Shipped, fixed seed          94 of 100    87.5 to 97.2% 9.5 Hz    23.7 Hz   ``handover_rate``
Shipped                      966 of 1,000 95.3 to 97.6% 9.2 Hz    31.0 Hz   seed 2578407679
Summed products (model)      959 of 1,000 94.5 to 97.0% 9.7 Hz    30.0 Hz   seed 2578407679
Shipped                      968 of 1,000 95.5 to 97.7% 9.2 Hz    32.0 Hz   seed 866904984
Summed products (model)      958 of 1,000 94.4 to 96.9% 9.8 Hz    39.2 Hz   seed 866904984
============================ ============ ============= ========= ========= =========================

All figures are from ``make test-ffe-stats``, and a repeat of the first seed gave the same counts.
The shipped estimate put 16 and 18 trials within 20 Hz that the summed products missed, against 9
and 8 the other way (p = 0.23 and 0.076). The summed products therefore stay in the model only, and
the design keeps the weighted mean of the phase differences. In both runs of 1,000 trials the lower
end of the interval for the shipped estimate lies above 95%, while the fixed-seed 100 trials of
``handover_rate`` stay at 94.

Directed tests
--------------

The directed tests run at 50 dB-Hz, where 20 Hz is more than five standard deviations of the
estimate, so a miss points at the arithmetic rather than at a noise draw. The scoreboard also
holds every start command to the bounds that the specification states for the epoch search (the
first guess never past the epoch and at most 6 added periods).

=================== =====================================================================================
Test                What it checks
=================== =====================================================================================
``bit_edge``        A data bit edge on the epoch between sums k and k + 1 for k = 0 to 3, twice each.
                    Every handover must end DONE within 20 Hz.
``residual_200``    Residuals of +-190, +-195 and +-200 Hz, half of them with a bit edge. Every
                    handover must end DONE within 20 Hz.
``code_wrap``       Code epochs 0.2, 0.5 and 0.9 samples after the snapshot start and 0.05 to 0.8
                    samples before the end of the period (peak index 0 after rounding, negative peak
                    position). Three epochs placed exactly at N(u) + H (H = 1,024 twice and 64) with
                    no code Doppler, for which the start index must be N(u) + H and the code phase 0.
``refusals``        NOT_DETECTED (not valid, not detected), XCORR ahead of UNREFINED, UNREFINED,
                    STALE at exactly 2^26 samples and for a snapshot after N(u), acceptance at
                    2^26 - 1, START_BUSY in the cycle after an acceptance, CHANNEL_BUSY for a handover
                    in progress (also with an undetected entry), a channel in track, an occupied
                    command slot and the ``i_went_idle`` cycle. ``o_status.refusal`` must equal
                    ``o_refusal`` in every request cycle.
``weak``            Power threshold 273,000 with a noise-only channel, a 30 dB-Hz channel and a
                    50 dB-Hz channel. The model's power test decides, and the first must end WEAK
                    with ``CMD_IDLE`` and ``o_failed``, the strong one DONE. Two more handovers get a
                    threshold set after their fifth sum, the largest that their power passes and the
                    next one up, and must end DONE and WEAK.
``reset_threshold`` The reset value of the power threshold (0x50000) with a noise-only channel, a
                    25 dB-Hz channel and two 42 dB-Hz channels. The first two must end WEAK and the
                    others DONE, with every command and update as the model predicts.
``restart_weak``    A threshold that fails every handover, and a firmware idle on each of the 16
                    channels that is applied on a strobe from one frame before to two frames after its
                    weak verdict, followed by a firmware start in track mode in that strobe cycle. The
                    weak ``CMD_IDLE`` must carry the run's tag, at least one verdict must fall in the
                    strobe cycle of the firmware idle, and every new run must be running at the end.
``idle_cancel``     Firmware idle right after the request, after the second sum and 0 to 200 cycles
                    after the fifth sum, then a second round that idles 12 cycles before to 3 cycles
                    after the measured update cycle. No update or idle may leave the unit in or after
                    the idle cycle, the outcome must be CANCELLED or DONE, and a new handover on
                    every channel must then match the model from its own five sums.
``many``            Sixteen handovers that must start on the same sample, so their fifth sums arrive
                    together. The status of every channel is checked while the sums come in, and
                    every update must come within 2,000 cycles of its fifth sum.
``doppler_limit``   Carrier steps of +-100,924,327 (the stated limit), 1,540 and 1,539 (either side of
                    a code aid of 1), -1 and 0, on channels whose run tag wraps from 4,095 to 0.
                    Every handover must end DONE within 20 Hz.
``foreign_dumps``   Eight channels started in acquire mode by firmware beside eight handovers. Their
                    dumps must be popped and dropped without a command or update, and the handovers
                    must end DONE within 20 Hz.
``reset``           Reset for 17 cycles with two handovers running, then a request in the first cycle
                    after reset with a snapshot at the first sample index. Every output pulse must be
                    low during reset, the status of every other channel must read zero after it, and
                    the request must be accepted and end DONE within 20 Hz.
``late_start``      H = 0 and an epoch exactly at N(u). The start reaches the channel after its start
                    sample, and the handover must end LATE with ``o_failed``.
``late_outcome``    The same with the unit's assertions switched off, to check the outcome.
=================== =====================================================================================

Known failures
--------------

``handover_rate`` fails with 94 of 100 trials within 20 Hz, as explained above.

Dump engine pick in four-state simulation
=========================================

The pick bench (``dv/ffe_pick``) runs ``mrl_ffe_dump`` alone in Icarus Verilog 13. In this
four-state simulator a select outside a vector's range reads as x, where Verilator and the Yosys
netlist wrap it into the range, so an index that turns negative is seen here. The unit is compiled
with ``SYNTHESIS`` defined, which leaves out the concurrent assertions that Icarus cannot parse and
builds the sums RAM from the IHP SRAM model, as the gate-level check does. The bench plays the
sixteen acquire-mode mailboxes and the channel contexts of ``mrl_ffe``, keeps every commit but a
final one, and fails when any output is x or z after reset or when no pop comes within 400 cycles
while a mailbox is pending.

============= ==========================================================================================
Test          What it checks
============= ==========================================================================================
``order_all`` All sixteen mailboxes pending at once, twice, with dumps that are dropped. Both times the
              pops must take channels 0 to 15 in order.
``single``    Each channel pending alone, once with the scan starting three channels above it and once
              six below it (modulo 16). The first is channel 12, scanned from channel 0 after reset.
``wrap``      Channel 9 served, then channels 3, 8, 9, 12 and 15 pending together. The pops must take
              12, 15, 3, 8 and 9 in that order.
``handover``  A five-sum handover on all sixteen channels at once, with the same prompt in every sum.
              Each round must be popped and committed in the order 0 to 15. The fifth sum of every
              channel must be final and not weak, with the start carrier step, the code step
              2^28 + floor(F * 43577 / 2^26) and an apply index 1,024 after its dump.
============= ==========================================================================================

You run the bench with ``make test-ffe_pick``, and ``make test`` includes it. It builds into
``build/ffe_pick`` with a log per test. The build fails when ``iverilog`` on the path is not
version 13 or the SRAM models are missing from ``$PDK_ROOT``.

Resampler loss check
====================

``make test-fe`` runs ``dv/fe/resampler_loss.py``, a NumPy check of the resampler windows of the
front end section. It correlates a noise-free PRN 1 code at 512 random delays through the windows
as built, through the same windows with the 7-input outputs scaled by 8/7, and through ideal windows
that split the inputs at the edges. ``fe.resampler_loss`` fails when, at any delay, the unscaled
short outputs lose more than 0.01 dB against the scaled ones. Rounding and clipping are not part of
the check.

Acquisition unit bench
======================

The bench drives ``mrl_acq`` through its ports and checks every result entry bit for bit against a
reference model written from the acquisition, FFT and front end sections of the interface
specification. The snapshot side of ``mrl_fe`` is a testbench model of its handshake and RAM, because
the front end section defines the snapshot contents and the capture and grant timing exactly. The
baseband strobe comes one cycle in five with a running sample index, as from ``mrl_time``.

.. code-block:: sh

   make test-acq                                   # CI set, default seed
   make test-acq ACQ_TESTS=abort,reset_mid ACQ_SEED=3
   make test-acq-stats                             # detection, false alarm and 1 ms x 10 time

Each test prints progress lines, then ``PASS acq.<name>`` or ``FAIL acq.<name>: <reason>``. A search
that gives no ``o_done`` within 40,000,000 cycles fails its test, and the unit is then reset so that
the next test can run. ``ACQ_SEARCH_LIMIT`` sets another limit, and the run prints the longest wait
for ``o_done`` before its totals. Assertions in the RTL are enabled, and a failed assertion stops the
run, so the buffer ownership assertions of the design are checked in every test. ``test-acq`` ends
with the NumPy map check. The CI set takes about 200 s of simulation on one core, and the build takes
about 80 s on eight cores. ``test-acq-stats`` takes about 15 minutes when its four tests run in parallel.

Components
----------

======================== =========================================================================
Component                Contents
======================== =========================================================================
``mrl_signal_pkg``       Seeded generator, C/A code and RF front end model shared with the top bench
``acq_model_pkg``        Bit-exact transform, front end path into the snapshot (mix, resampler,
                         packing) and the search model (grid with sub-bins, wipe and fold,
                         conjugate multiply, inverse pre-shift, power, exponent alignment, peaks,
                         ratio test, phase 2, cross-correlation check)
``acq_scene_pkg``        Scenes of satellites placed relative to the first snapshot sample, entry
                         comparison and detection criteria
``acq_tb``               Unit, strobe source, snapshot model with ownership checks, busy and done
                         monitor, test sequencer
``numpy_map_check.py``   Floating-point circular correlation of a dumped snapshot
======================== =========================================================================

The RF model is the one of the top bench, in the real format on a 4.092 MHz IF, with the 2-bit
threshold at one noise sigma. The code phase and the Doppler phase of a satellite are given at the
first sample of the first capture of the test, so a scene does not depend on the start index that
the unit picks, and later captures of a long integration see the code drift of the signal. Every
capture draws new noise. A satellite is counted as found when its entry is detected, its code phase
is within 2 samples of the generated one at the entry's snapshot start, and its frequency is within
the tolerance that the test states.

Snapshot model
--------------

The model accepts or refuses a capture by the rules of the front end section (busy, grant, lock,
length and start index against N(u)), raises ``i_snap_busy`` from the next cycle, and pulses
``i_snap_done`` 2 cycles after the strobe of the last input sample. It grants the read lock by the
stated rule and answers a read one cycle later. The snapshot contents are computed when the capture
is accepted, from the same RF model that the test describes, through the decode, IF mix, resampler
and packing of the front end section. Every capture is kept, and the model of a long integration
takes them in the order in which the unit asked for them. A read without the grant, a read above word 2559 and a capture
request while the grant is high are counted as ownership errors and fail the test.

NumPy cross-check
-----------------

``map_dump`` writes the snapshot samples and the model's accumulator map of one PRN (all cells of a
T = 1 ms, N = 4 search over 7 bins with sub-bins) into ``build/acq``. ``numpy_map_check.py`` wipes
each block with the exact cell frequency, correlates it with the code replica by ``numpy.fft`` and
sums the power over the blocks. It requires the same peak cell and code phase in both maps, a peak
within one sample of the generated code phase, and a largest difference of the peak-normalized maps
of at most 0.05. The bound allows for the 16-phase wipe table (up to 11.25 degrees and about 3%
amplitude error), the 16-bit rounding in every transform stage and in the product, and the power
scaling. A wrong sign, shift or index order moves whole peaks and gives a difference of 0.3 or more.

Detection settings
------------------

The use case 2 tests run the cold search settings (21 bins at 1,000 Hz around zero Doppler,
``bin_half_count`` = 10) with ``detect_ratio`` = 56 (1.75). A noise-only Monte Carlo of the ratio
statistic over 42 cells of 2,048 independent powers with 10 sums each puts the 99.9% point of the
ratio at 1.61, so 1.75 keeps the false alarm rate well below 1% while a 42 dB-Hz signal gives a ratio
of 3 to 5. Each trial searches only the PRN of its satellite to fit the time budget, and every
searched PRN covers all 21 bins (42 cells with sub-bins) and all 2,048 code phases. The Doppler of a
trial is drawn from −9 kHz to +9 kHz and the code phase from the whole period. The false alarm test
searches PRNs chosen at random on snapshots with noise only, and each searched PRN counts as one
trial.

Tests
-----

==================== ======================================================================== =========
Test                 What it checks                                                           Covers
==================== ======================================================================== =========
busy_done            ``o_busy`` high from the cycle after the start until the cycle after     protocol
                     ``o_done``, one ``o_done`` per search, status busy equal to ``o_busy``
exact_basic          Two satellites, three PRNs, T = 1 ms, N = 2, phase 2: every entry exact  model
exact_random         Six random settings (T, step, N including N above 10/T, span, center,    model
                     ratio, phase 2, check, guard, margin) with one satellite and one PRN of
                     noise, and the widest grid (span field 63 acting as 40): every entry
                     exact
cold_timing          32 PRNs x 21 bins, T = 1 ms, N = 1, three satellites: exact entries,     UC2
                     cycles from ``i_snap_done`` to ``o_done`` at most 3,273,600 (40 ms)
cold_timing_check    As cold_timing with twelve satellites (one at 60 dB-Hz, the others at    UC2
                     44 to 49 dB-Hz) and the check on: exact entries, the RTL's cycles and
                     the model's forward transforms (2,048 cycles each) at most 40 ms
detect               6 trials at 42 dB-Hz, 1 ms x 10: at least 90% found, every entry exact   UC2
false_alarm          4 PRN searches on a noise-only snapshot, 1 ms x 10: at most 1% reported  UC2
bit_edge_1ms         Data sign change 4.5 ms into a 1 ms x 10 snapshot at 44 dB-Hz: found     corner
bit_edge_10ms        Data sign change 3 ms into a 10 ms coherent block at 48 dB-Hz: found     corner
                     within 125 Hz
between_bins         Doppler 1,500 Hz, halfway between 1 kHz bins, 44 dB-Hz: found and        corner
                     refined to within 100 Hz
strong_xcorr         Satellite at 60 dB-Hz, all 32 PRNs at T = 10 ms over ±1.1 kHz with the   corner
                     check enabled (margin 128): no PRN without a signal reported
strong_with_weak     As strong_xcorr with a real satellite 20 dB weaker: the weak one found   corner
                     and not demoted, no PRN without a signal reported
strong_xcorr_1ms     As strong_xcorr at 1 ms x 10, 1 kHz steps over ±4 kHz, ratio 1.75, with  corner
                     the satellite at 62 dB-Hz
strong_with_weak_1ms As strong_with_weak at 1 ms x 10, with the weak satellite at 42 dB-Hz    corner
blind_zone           T = 10 ms, 250 Hz step, satellites at 40 dB-Hz 100 Hz and 125 Hz from    corner
                     a bin: both found within 50 Hz
abort                Abort in phase 1 (the six finished PRNs exact and unrefined, the rest    abort
                     empty), in phase 2 (refined entries as the final model, the others as
                     phase 1), and while the front end refuses the capture (done within 16
                     cycles, every entry empty, ``capture_error`` set), then a full search
start_busy           Starts while busy, during the capture and during the search: one         protocol
                     ``o_done`` and the entries of the first settings
reset_mid            Reset during phase 1: no ``o_done``, lock released, then an exact search reset
capture_refused      Three refused requests: retried, ``capture_error`` set, entries exact    capture
                     with the accepted start index
long_integration     T = 2 ms, N = 6 (two captures a cell, code drift offsets, new            model
                     measurement of the detected PRN), two PRNs: every entry exact, the
                     satellite found
long_refine          As long_integration with phase 2 (``test-acq-stats``)                    model
map_dump             Exact search whose map and snapshot feed the NumPy check                 model
directed             One search from plusargs (``+coherent``, ``+step``, ``+half``,           debug
                     ``+noncoherent``, ``+mask``, ``+center``, ``+doppler``, ``+refine``,
                     ``+xcorr``), not in the CI set. ``+model_trace`` prints the decisions of
                     the cross-correlation check in the model
detect_stats         40 trials as in detect (``test-acq-stats``)                              UC2
false_alarm_stats    100 PRN searches on 25 noise-only snapshots (``test-acq-stats``)          UC2
search_time_10       32 PRNs x 21 bins at 1 ms x 10, cycles after the snapshot                UC2
==================== ======================================================================== =========

Results
-------

The figures below are from seed 1. The cold search time depends on the number of detected PRNs,
because each adds 5 transforms of phase 2 (8 PRNs were detected, 3 of them satellites, since the
ratio of 1.75 is set for N = 10 and lets noise and leak peaks through at N = 1).

============================================ ======================= =========================
Figure                                       Measured                Target
============================================ ======================= =========================
Cold search time after the snapshot          2,912,513 cycles        3,273,600 cycles (40 ms)
(32 PRNs x 21 bins, T = 1 ms, N = 1)         (35.59 ms)
Cold search time, twelve satellites, check   2,955,749 cycles        3,273,600 cycles (40 ms)
on (RTL with the earlier check)              (36.12 ms)
Forward transforms of that search in the     1,448 (36.24 ms)        3,273,600 cycles (40 ms)
model (check of the specification)
Search time after the snapshot at 1 ms x 10  27,687,169 cycles       reported only
(32 PRNs x 21 bins)                          (338.3 ms)
Detection at 42 dB-Hz, 1 ms x 10 (CI)        6 of 6                  at least 90%
Detection at 42 dB-Hz, 1 ms x 10 (stats)     40 of 40, lowest peak   at least 90%
                                             to second peak 2.72
False alarms, 1 ms x 10 (CI)                 0 of 4                  at most 1%
False alarms, 1 ms x 10 (stats)              0 of 100                at most 1%
NumPy map difference                         0.028, correlation      0.05
                                             0.988
============================================ ======================= =========================

Every entry of every search in both runs matched the model bit for bit, including the two failing
tests below, whose failures are in the detection behaviour that the specification prescribes.

The four cross-correlation tests fail, because the RTL does not yet run the check of the
specification. Their reasons are in the known issues. Each of them prints the decision of the
model for every checked candidate: where the predicted leak is largest, its level at the
candidate's code phase, and the observed peak over the prediction plus the floor.

End-to-end bench
================

The end-to-end bench runs ``mrl_top`` from a cold start to timestamped data bits and reconfigures it
under traffic. Stimulus goes through the pins only: the sample port, the APB4 slave and the reset.
The signal comes from the RF model of the shared testbench classes, and every expected value comes
from the generator's truth (PRN, code phase, Doppler, carrier phase and data bits), never from the
design. The bench writes registers through the names of ``include/mrl_regs.h``, so a missing or
wrong header entry fails the test.

A probe is bound into ``mrl_corr``. It reads the observation points ``lane_visit_valid``,
``lane_visit_channel`` and ``lane_visit_index`` and the ports ``i_cmd``, ``i_ffe_cmd``,
``i_loop_upd``, ``i_ffe_upd``, ``i_bb_valid``, ``i_bb_index`` and the loop mailbox pops. From the
visits it builds, for every channel, the runs of consecutive sample indices, so a lost or repeated
sample shows as a broken run. The commands give the sample at which each command applied, and the
updates give the switch to track, the refined handover frequency and the bit-sync alignment. At the
end of every test, each track dump made after bit sync must have ``ms_in_bit + length_ms`` of at
most 20 and, on a channel with a satellite, hold no bit edge of the generator. Two samples of slack
at each end allow for the code tracking error.

Running the tests
-----------------

Each test runs in its own process, two at a time, and prints progress lines and then
``PASS e2e.<test>`` or ``FAIL e2e.<test>: <reason>``. A cycle watchdog prints ``FAIL e2e.watchdog``
if a test hangs. RTL assertions are enabled.

.. code-block:: sh

   make test-e2e                                   # the four tests, default seed
   make test-e2e E2E_TESTS=reset E2E_SEEDS=7       # one test, another seed
   make test-e2e-long                              # the four tests on seeds 1, 2 and 3

Logs are written to ``build/e2e/<test>.<seed>.log``. The plusarg ``+trace_locks`` prints the loop
status of the tracked channels every 2 ms in the reset test.

Signal and settings
-------------------

Every run stays below 60 ms of signal. The signal is real IF at 4.092 MHz (``FE_IF_STEP`` =
2^30) with satellites at 47 to 50 dB-Hz and Doppler drawn in ±5 kHz. The sample stream starts only
after ``FE_IF_STEP`` is written, so the IF phase of sample n is exactly n/4 cycle and the channel
carrier phase can be compared with the truth.

The cold start places the first bit edge of every satellite in track at a random point between 17
and 18 ms, with a sign change there, and draws every other bit at random. The code phase stays
random because the edge falls anywhere in that millisecond. This is needed because a whole data bit
is pushed only after the partial bit that follows alignment, so the first pushed bit ends about
40 ms after the first sign change in track.

============================ ====================================================================
Setting                      Value
============================ ====================================================================
Search                       T = 1 ms, N = 1, 21 bins at 1 kHz, centre 0, phase 2 and the
                             cross-correlation check enabled
Detection                    ``detect_ratio`` 64 (2.0), ``guard_steps`` 4, ``xcorr_margin`` 32
PRN mask (cold start)        the 5 present PRNs and 2 absent ones
Handover                     ``HO_MIN_LEAD`` 1024 and ``HO_POWER_THRESHOLD`` 0x50000 (reset values)
Loop profile 0 (and 2, 3)    first-order PLL at 50 Hz, first-order FLL at 10 Hz, first-order DLL
                             at 2 Hz, dump length 1 ms (2 ms for profile 2)
Loop profile 1               PLL 40 Hz, FLL 8 Hz, DLL 1 Hz, dump length 1 ms
Lock detectors               10 dumps, phase lock threshold 0.5, C/N0 threshold 1.75 (Q15 57,344)
Bit sync                     threshold 1, margin 1
============================ ====================================================================

The PLL is first order and wide because a random start phase must be pulled in within a few
milliseconds. A bit-sync threshold of 1 lets the first sign change in track decide the alignment.
Note that a sign change made by the PLL pull-in would also be taken, which is why the first edge
is placed about 2 to 3 ms after the switch to track.

Tests
-----

============ ============================================================================
Test         What it checks
============ ============================================================================
cold_start   Snapshot and cold search through the registers. Every present PRN must be
             detected and refined and every absent PRN valid and not detected. Code phase
             and frequency of each entry are scored against the truth. Each satellite is
             handed to a channel through ``HO_TARGET`` and ``HO_REQUEST``, and each start
             command must land on a code epoch. The handover must end DONE, the refined
             carrier step is scored, and ``HANDOVER_DONE`` must be set without
             ``HANDOVER_FAILED``. Tracking runs in closed loop to bit sync. A one-shot
             epoch record is scored for mode, bit sync, ms in bit, code phase and carrier
             phase, which also gives each channel's Costas sign. The data bits popped
             from ``BIT_FIFO_POP`` are scored for end sample index and sign, and every
             channel must deliver at least one bit. This covers use cases 2 and 3 from
             end to end.
reconfigure  Six channels started by firmware in track. After lock, channel 5 gets a
             profile change (taken at once, or at the next bit edge when the channel is
             bit synced), a spacing change, an IDLE and a new handover from a search made
             in traffic, and a PPS offset of 700 cycles is committed while the profile
             change waits. Channels 0 to 4 must keep both lock flags (read every
             millisecond through ``CH_STATUS``) with ``CH_LOCK_LOST`` clear, and must
             hold one unbroken run of visits from their start to the end. Channel 5 must
             stop on the sample before the IDLE applied. Exactly one PPS interval must be
             stretched by the offset and all others must equal the period. This is use
             case 5.
reset        Reset during a search (phase 1) with three channels tracking, and during a
             handover collecting its prompt sums. After each reset, an ``ID`` read has
             its setup phase in cycle 0 and one wait state, and a strobe in cycle 0
             becomes sample 0 with its baseband strobe in cycle 2. Every channel and
             handover channel status, ``ACQ_STATUS``, ``INT_STATUS``, ``CH_BUSY``,
             ``CH_LOCK_LOST``, the data-bit and measurement FIFO levels,
             ``EPOCH_SEQUENCE`` and ``PPS_STATUS`` must read 0, ``HO_STATUS`` must show
             the refusal NOT_DETECTED of the empty result table, and no channel may be
             visited. A final search and handover must then complete with the other
             channels locked.
restart      Six channels tracking. Each restart is done alone while channels 0 to 4 are
             watched for visits and locks: IDLE of channel 5, an abort of an 8-PRN search
             in phase 1 (``ACQ_DONE`` within 20,000 cycles, ``aborted`` set, some but not
             all entries valid, none refined) followed by a full search, a measurement
             FIFO flush between records (next record whole with sequence 2), and a
             data-bit FIFO flush with bits waiting.
============ ============================================================================

Tolerances
----------

==================================== =======================================================
Quantity                             Limit
==================================== =======================================================
Acquisition code phase               ±1 sample at 2.048 Msps from the first epoch after the
                                     snapshot start
Acquisition frequency                ±250 Hz, the pull range of the handover estimate
Handover start code phase            ±0.1 chip at the start sample
Handover frequency (refined step)    ±20 Hz (use case 3 of the requirements)
Code phase at the epoch              ±0.15 chip
Carrier phase at the epoch           ±0.15 cycle from the nearest half cycle
Ms in bit at the epoch               exact
Data bit end sample                  ±1 sample of the generator's bit edge, which is the
                                     code tracking error of about 1/16 chip
Data bit sign                        exact, through the Costas sign taken from the epoch
==================================== =======================================================

Results
-------

The last run of ``make test-e2e`` with the default seed passed all four tests. Each test ran
alone in its process, two at a time, on a shared 8-core machine under heavy load. The run took
4 minutes 43 seconds of processor time and 9 minutes 19 seconds of wall time, so the run times
below are longer than on an idle machine.

============ ====== ====== ========= ===========
Test         Result Checks Signal    Run time
============ ====== ====== ========= ===========
cold_start   PASS   1,725  58.1 ms   443 s
reconfigure  PASS   1,740  40.3 ms   382 s
reset        PASS   1,373  34.2 ms   113 s
restart      PASS   1,052  47.7 ms   116 s
============ ====== ====== ========= ===========

An earlier run of ``make test-e2e-long``, before the bit-edge check was added, passed all twelve
runs (the four tests on seeds 1, 2 and 3).
Over those seeds and the default one, the handover frequency error of the 20 handovers stayed
between -7.01 and 16.84 Hz.

Measured figures of the cold start with the default seed:

=============================================== ======================================
Figure                                          Value
=============================================== ======================================
Search of 7 PRNs, ``ACQ_CONTROL`` to ``o_irq``  766,392 cycles (9.36 ms)
Acquisition code phase error                    -0.47 to 0.21 samples
Acquisition frequency error                     -128.6 to 74.9 Hz
Handover start code phase error                 -0.091 to 0.005 chip
Handover frequency error                        -4.91 to 5.35 Hz
Switch to track after sample 0                  14.56 to 15.15 ms
Bit sync after the switch to track              3 to 4 ms
Code phase error at the epoch                   -0.000 to 0.061 chip
Carrier phase error at the epoch                -0.037 to 0.079 cycle
Data bits scored                                5, one per channel
=============================================== ======================================

Limits
------

Only one whole data bit per channel fits in 60 ms, so the bit sign check rests on the Costas sign
found at the epoch, not on a run of bits. The handover power threshold is at its reset value and
every satellite is strong, so the WEAK outcome is not reached here. Tracking quality (jitter against the thermal-noise formulas) is left to
the loop unit bench. The continuous checks use the default seed only, and the long target runs
three more seeds outside CI.

Time-transfer core bench
========================

The bench in ``dv/tts`` drives ``mrl_tts`` through its ports, with the three clocks, the marks and
the pulse input modelled in bench time. A model of the time of day, the PPS output and the registers
predicts ``o_tod_sec``, ``o_tod_ns``, ``o_tod_valid``, ``o_pps`` and ``o_pps_fine`` in every cycle and
the answer of every APB access, and the bench compares them. ``make test-tts`` runs each test in its
own simulation and prints ``PASS tts.<name>`` or ``FAIL tts.<name>: <reason>``. You can run one
test with ``build/tts/obj/Vtts_tb +test=<name>``.

Most tests let the model follow the servo's rate and steps through a probe bound to the inputs of
the time-of-day unit. The servo step tests below do not use the probe. Each of them places the step
strobe p from its own stimulus and tells the model the step to expect, so the time of day, PSLVERR
and ``o_irq`` are judged at the ports alone. The strobe of a firmware error is the cycle after the
completing cycle w of its ``SERVO_FW_ERROR_HI`` write, and a pulse whose first high sample is taken
by the falling edge in cycle k reaches the servo in cycle k + 6. The interface specification leaves
the servo's latency to the servo design document, which gives 19 cycles from that strobe to the
output and the step strobe, so p = w + 20 for firmware and p = k + 25 for a pulse. Each step is
checked in these cycles:

* T(p + 1) is T(p) plus one addend, and T(p + 2) = T(p + 1) + A(p + 1) + D, normalized with the
  second length held in cycle p + 1,
* ``o_irq`` (only ``SERVO_STEP`` enabled) is low up to cycle p and high from cycle p + 1,
* no ``o_dco_valid`` comes between the update's strobe and p + 4.

Afterwards ``STEP_USED``, ``STEP_RANGE``, ``SERVO_ERROR`` and one more ``SERVO_UPDATES`` are read,
and ``SERVO_OUT``, ``SERVO_INTEG``, ``SERVO_AVERAGE`` and ``o_dco_word`` must not have changed.
The servo runs on the DCO actuator with gains that saturate the output on any large error, so a
filter run in place of a step shows. PPS is enabled, so the model also checks that no step makes
an edge.

=================== ==============================================================================
Test                What it checks
=================== ==============================================================================
servo_step          An error at the step threshold runs the filter. Firmware steps forward over a
                    second boundary and back over one, the step used up by the first (a later
                    error runs the filter and loads the output in cycle p), a start that clears
                    ``STEP_USED``, and no step with ``STEP`` clear. Pulse steps back from early in
                    a second and forward from late in one, with the popped stamp compared with
                    T(k) + (A(k) >> 18), and a pulse step with ``TS_CTRL.PULSE`` clear
step_second_write   A write of a shorter ``TOD_SECOND`` completing in each cycle from p − 4 to
                    p + 4, with a step that lands between the two second lengths. Only the write in
                    cycle p is refused, and ``TOD_SECOND`` reads back unchanged after it. Writes up
                    to p − 1 make the step carry at the new length, and later ones leave the step
                    on the old length and carry once at the new length when it takes effect
step_second_range   Firmware steps of ±(S·2^16 − 1), ±S·2^16 and ±(S·2^16 + 1) from LOCKED, with
                    S shortened by a write completing in cycle p − 1 or p − 2. The steps inside
                    are made and normalized at the new S. The others are dropped, with the time of
                    day unchanged, no ``SERVO_STEP``, ``STEP_RANGE`` clear to a read taken in
                    cycle p and set to one taken in p + 1, the output, J and H unchanged, and a later
                    error running the filter. A write of the shorter S in cycle p is refused and
                    the step of S·2^16 is made on the old S
step_commit         A ``TOD_COMMIT`` step completing in cycle p − 1, p and p + 1, forward with two
                    carries in all and backward with borrows, and a set in cycle p, which gives
                    T(p + 2) = the shadow with ``SERVO_STEP`` still raised
=================== ==============================================================================

The specification does not say whether a ``TOD_SECOND`` write in the strobe cycle of a step that
the range test drops is refused, nor whether a step update in LOCKED with an error above
``SERVO_UNLOCK_THRESHOLD`` returns to TRACK, so no test judges either. The cycle of the servo's
first range test is in the servo design document only, and ``step_second_range`` relies on it for
the writes in cycle p − 2. The known issues give the behaviour seen in both open cases.

APB4 makes the master hold the address, data and strobes until ``o_pready``, so a write whose setup
phase falls in a core reset, or whose access phase a reset begins, completes in r0 and is judged on
the reset values. The model judges ``o_pready`` in every cycle in which ``i_rst_n`` is low, the first
one included, and the write in r0 like any other.

================== ==============================================================================
Test               What it checks
================== ==============================================================================
reset_held_write   Writes to every region held across a core reset of 1 to 6 cycles, with the
                   setup phase in the cycle before the reset and in each reset cycle (27
                   placements per write, 49 writes). The refused ones are ``SCRATCH`` with
                   partial strobes, ``TOD_SECOND`` of 465, 999 and 1000000001, ``TOD_INCR_NS`` of
                   0 and 0x10, ``PPS_WIDTH`` of 0, ``TOD_COMMIT`` of 0 and 3, ``TOD_SLEW_COMMIT``
                   of 3 and a start at the reset rate of 0, ``TS_CTRL`` thresholds 0 and 17,
                   ``TX_DELAY`` with partial strobes, ``SERVO_COUNTS`` with ``LOCK`` or
                   ``RESUME`` of 0, ``SERVO_CTRL`` with ``SOURCE`` 3, ``SERVO_FW_ERROR_HI`` with
                   the reset source, ``DMTD_CTRL`` with ``K`` of 9 and 17, ``M`` of 9, ``GLITCH``
                   of 0 and a field change in the enabling write, and one read-only register per
                   region. Each has an accepted value beside it. ``o_pready`` must be low from
                   the first access cycle to r0 − 1 and high in r0, with ``o_pslverr`` high in r0
                   for the refused writes only. The register is read back after each write and
                   must hold its reset value after a refusal and the value that its table gives
                   after an accepted write
================== ==============================================================================

Continuous integration
======================

CI runs ``bash .ci/run`` on a clean clone as root, with an empty ``HOME`` and no standard input. The
script installs its packages with apt, checks the tools that come with the machine image, and then
runs these steps in order:

================ ==============================================================================
Step             Contents
================ ==============================================================================
``make lint``    Verilator ``-Wall`` and slang on the shipped build
``make elab``    Yosys elaboration of the whole design
``make test``    Every bench, ending with ``N passed, N failed``
``make formal``  Every SymbiYosys job under ``formal/``
``make mutants`` Every row of the mutant table against its test
================ ==============================================================================

Every step runs even when an earlier one fails. The script prints the time of each step (for
example ``ci: make test took 1030 s``) and the total, ends with the summary line of ``make test``,
and exits non-zero when any step failed. ``make coverage`` is not part of CI because it builds every
bench a second time. You run it by hand, as described in Code coverage.

Cores and build jobs
--------------------

Nothing in the run depends on the number of cores. ``make test`` runs as many benches at once as
``TEST_JOBS`` says. By default this is the number of cores up to two and about a third of them on
larger machines. The cores are shared among the running benches as Verilator build jobs
(``BUILD_JOBS``). The benches start longest first, in the order e2e, ffe, acq, top, loop, corr and
fft, and are reported in name order. ``make formal`` runs ``FORMAL_JOBS`` SymbiYosys jobs at once,
one per core by default, and prints each result as its job ends. You can set these variables on the
command line:

.. code-block:: sh

   make test TEST_JOBS=1                     # one bench at a time
   make test-top BUILD_JOBS=4                # one bench with four build jobs
   make formal FORMAL_JOBS=1                 # one proof at a time

The long statistical and multi-seed runs (``make test-acq-stats``, ``make test-e2e-long``) are make
targets of their own and are not part of CI.

Compiler cache
--------------

``.ci/run`` installs ccache and keeps its cache in ``build/ccache``, with the repository as base
directory. The benches of ``make test`` fill the cache, and each mutant row, which builds its bench
in a copy under ``build/mutants``, reuses every object whose C++ file did not change. Verilator is
called with ``--output-groups 0`` so that each of its output files is compiled on its own. Grouped
files would change as a whole when one module changes and then miss the cache. ``make mutants`` uses
ccache whenever it is installed, also outside CI. It starts Python with locale coercion turned off
(``PYTHONCOERCECLOCALE=0``), because ccache hashes ``LC_CTYPE`` and a coerced locale would make every
mutant build miss the objects of ``make test``.

Mutant rows
-----------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the tracked files,
builds only the bench that the row's test column names, and stops that bench at the first failure
of a matching test, which is the kill. A row whose test column names one test of the top-level,
end-to-end, acquisition, handover or loop bench (for example ``top.pps``) runs only that test. Such
a column is narrowed from ``top.*`` or the like only when that test killed the row in a run of its
whole bench (row 29 by ``top.hold_reset``, row 33 by ``acq.exact_basic``), or for a row judged by
its proof alone. The handover and loop benches print each result as
soon as its test ends, so a failure is seen without waiting for the other tests. Rows run as many
at a time as there are cores, up to four, and the rows of benches with long rows start first.

Rows of the acquisition bench run with ``ACQ_SEARCH_LIMIT=17000000``, so a search without
``o_done`` fails after 17,000,000 cycles instead of 40,000,000. Row 33 stops the search and is
killed only by this watchdog. The longest wait for ``o_done`` in ``make test-acq`` is 12,968,424
cycles, which leaves a margin of 31%, and every test of the bench passes with the limit. Row 21
hangs the loop engine, so the loop bench's watchdog ends ``loop.random_seed2`` after 10,000,000
cycles, and the bench reports that test as ended without a result, which is the kill.

A row counts as run only when its bench built and printed results. A build failure, a crash without
a result, or no result within 900 s of wall time is reported as a row that did not run. The target
exits non-zero when a row survives or did not run, unless the row is listed in the known issues or
a survivor is proved equivalent as described below.

Equivalence proofs
------------------

A surviving row can be proved equivalent instead of killed. ``formal/mutants/proofs.tsv`` lists
those rows, and ``make formal`` proves each of them with SymbiYosys as job ``mutant_<row>``. For
every listed row, ``formal/mutants/miter.py`` copies the tracked files under ``rtl/`` into
``build/formal`` and applies the row with the function that ``make mutants`` uses, so the fault
lands on the line that the mutant run changes, even after edits have moved it. The modules of the
copy are renamed, and a miter drives the original unit and the copy from the same inputs. Reset is
held in the first cycle only. From the second cycle on, every output of the two must be equal in
every cycle, and a reset at any later time (for example in the middle of a capture) is one of the
free inputs. The port and register names are read from the unit with Yosys when the job is built,
so a port that is added later is compared without an edit.

A rules file in ``formal/mutants`` can add the input rules of the port as assumptions, limit the
compare of an output to the cycles where the specification defines it, and state an invariant of
the mutated register. With ``equal`` in the registers column, every other register of the unit's
top module is also asserted equal in both copies, which lets k-induction close. An undecided or
timed-out job fails ``make formal`` like any other.

=== ========================== ============================================= ========================
Row Unit                       Invariant given                               Engine
=== ========================== ============================================= ========================
7   ``mrl_fe_snap_ctrl``       word slot equal while a capture runs or       k-induction, depth 3
                               closes, all other registers equal
13  ``mrl_acq_peak``           every entry equal, used flags a prefix of     k-induction, depth 3
                               ones over entries sorted by value and index
19  ``mrl_fft``, L = 3, 4 bits none                                          ABC ``scorr``, then
                                                                             ``pdr``
=== ========================== ============================================= ========================

Row 13 changes the shift condition of the sorted peak list from ``entry > 0 && beaten[entry-1]`` to
``entry > 0 || beaten[entry-1]``, so it differs only for an entry that is not beaten below one that
is not beaten either. An unused entry always counts as beaten, so both are used and the shift copies
the same flag. Its proof runs on the unit at its shipped size (L = 11, 32-bit powers). The rules
file asserts the values, indices and used flags of both copies equal, because the registers column
reaches only plain registers and not these arrays, and it asserts in the original copy that the used
flags form a prefix of ones over entries sorted by value and then index. Both copies start from zero,
so the entries without a reset match. At entry 0 the mutated condition reads ``beaten[-1]``, outside
the array. SystemVerilog reads it as X, and an ``if`` on X takes the same branch as the original.
Yosys reads it as undefined, and the zero start sets it to 0, which has the same effect.

The FFT proof runs at L = 3, the smallest size of the unit, with 4-bit data. Its rules file holds
the input rules of the port as assumptions, except the range rule, and compares ``o_re`` and
``o_im`` from the first output point after reset on. Before that point the outputs carry the flush
points that entered ahead of the first transform, whose direction tag is the mutated reset value,
and the specification defines no value for them. ``o_valid``, ``o_first`` and ``o_index`` are
compared in every cycle. Both copies start with every flop at zero, so that the data flops without
a reset match, and ABC merges the registers that stay equal before ``pdr`` proves the outputs.

In a ``make formal`` run of 20 December 2026 on an 8-core machine shared with other jobs (load
average about 20), the target took 744 s with 14 jobs passed. ``mutant_7`` took 1 s of it and
``mutant_19`` 131 s.

``make mutants`` reports a survivor with a passing proof as ``SURVIVED, proven equivalent by
formal.mutant_19`` and does not count it as open. A row whose ``simulate`` column in the proof table
reads ``no`` is not run at all. Its verdict is its proof, reported as ``not simulated, proven
equivalent by formal.mutant_13``, and the test in its mutant row names the test that exercises the
mutated line. Rows 7 and 13 are judged this way. Row 13 names ``acq.exact_basic``, and its run of the
whole acquisition bench took 894 s of ``make mutants`` without killing it. Row 7 names
``e2e.cold_start``, because the reset of every test runs its line, and its run of the whole
end-to-end bench took 453 s of ``make mutants`` without killing it. ``make mutants`` looks for the
result in ``build/formal``, and the result must be newer than the mutant table, the proof table,
``miter.py``, the rules file and the mutated file. Without such a result the row is reported as not
proven, so you run ``make formal`` before ``make mutants``, as CI does.

Run time
--------

A ``taskset -c 0,1 bash .ci/run`` of this release's RTL, benches and proofs, on a clean clone
with 2 cores of an 8-core machine whose other cores ran two simulations, gave these times. The
compiler cache had 1,599 hits and 594 misses.

================ ======== ===============================================================
Step             Time (s) Result
================ ======== ===============================================================
``make lint``          11 clean
``make elab``           7 clean
``make test``         997 213 passed, 0 failed, 4 failing tests listed in the known issues
``make formal``       161 29 passed
``make mutants``      395 36 killed, 3 proven equivalent, 1 waived (row 17)
Total               1,574 exit 0
================ ======== ===============================================================

Gate-level check
================

The gate-level check runs one short directed test on the synthesized netlist of ``mrl_top`` in Icarus
Verilog. Every flop of the netlist and every word of the SRAM models starts from X, so the test shows
that reset brings the control outputs to known values and that the mapped logic starts a channel,
records an epoch and drives a PPS edge. The same bench also runs on the RTL in Verilator, which is how
it is debugged before a netlist exists.

.. code-block:: sh

   make synth                                       # writes the netlist into build/synth
   make gate-sim                                    # bench on that netlist in Icarus
   make gate-sim GATE_NETLIST=<path>/1_2_yosys.v    # bench on another netlist
   make gate-sim GATE_NETLIST=rtl                   # bench on the RTL in Verilator

``scripts/gate.sh`` compiles the bench, the netlist, the standard-cell models of the PDK
(``sg13g2_stdcell/verilog``) and the SRAM macro models of the PDK (``sg13g2_sram/verilog``) with
``iverilog -gno-specify -DFUNCTIONAL``. The macros need ``FUNCTIONAL`` because their timing view
feeds the memory core from nets that only the specify block drives. The script turns the plain
``#define`` lines of ``include/mrl_regs.h`` into Verilog parameters (``build/gate/mrl_regs.vh``), so
the bench uses the header's names and values. It fails when the netlist is missing, the compile
fails, the simulator exits with an error, any ``FAIL`` line appears, or a test prints no ``PASS``
line. The target is not part of CI.

The bench is plain Verilog. It runs the clock at 81.84 MHz and holds ``i_rst_n`` low for 16 cycles
with every input driven. Samples start in cycle 3, one strobe in five, with random 2-bit values from
a fixed seed, and ``i_event`` stays low. Every APB access waits for ``o_pready``. The bench prints
progress lines, then ``PASS gate.<name>`` or ``FAIL gate.<name>: <reason>`` for each test, and a
cycle watchdog prints ``FAIL gate.timeout``.

======================= ==========================================================================
Test                    What it checks
======================= ==========================================================================
``first_access``        An ``ID`` read whose setup phase is in the first cycle after reset, then
                        ``VERSION``, and ``TIME_CYCLE`` against the bench's own cycle count.
``channel_start``       A track START of channel 0 with the seed of PRN 1, 40 samples ahead.
                        ``CH_STATUS_0`` must show mode track and tag 1.
``epoch_record``        A one-shot epoch on the channel's 100th sample. The 86 words of the record
                        must all be known. The header must carry the requested index, the cycle of
                        that sample's strobe and sequence 0. Channel 0 must match its chip, code
                        fraction and carrier phase computed from the start values, and channels 1 to
                        15 must be zero. ``MEAS_LEVEL`` must be 0 after the pops, and
                        ``EPOCH_READY`` must raise ``o_irq``.
``pps_edge``            A width and guard of 16 cycles, a first edge 600 cycles ahead and an offset
                        of 1.5 cycles that applies at once. ``PPS_NEXT`` must show the moved target,
                        ``o_pps`` must rise in exactly the predicted cycle and stay high for
                        16 cycles, ``PPS_EDGE`` must equal the predicted cycle and
                        ``PPS_RESIDUAL`` must read 0x8000. Clearing ``INT_STATUS`` must bring
                        ``o_irq`` low.
``reset_outputs``       Over the whole run, ``o_pready``, ``o_pps`` and ``o_irq`` must be low from
                        the first clock edge in reset, ``o_pready``, ``o_pslverr``, ``o_irq`` and
                        ``o_pps`` must be known in every cycle from cycle 0, and ``o_prdata`` must
                        be known whenever ``o_pready`` is high.
======================= ==========================================================================

Verilator has only two states, so the X checks cannot fail on the RTL. They are meaningful only on
the netlist. The simulation has zero delay, because timing is left to static timing analysis.

====================================== =============== ====== ====== ========
Run                                    Source          Result Cycles Run time
====================================== =============== ====== ====== ========
``make gate-sim GATE_NETLIST=rtl``     RTL, Verilator  5 PASS 1,265  77 s
``make gate-sim``                      netlist, Icarus 5 PASS 1,265  203 s
====================================== =============== ====== ====== ========

Run times include the build. The netlist run used the netlist that ``make synth`` wrote from the
shipped sources (563,766 cells and 30 SRAM macros). It was made while ``pps_edge`` still accepted a
rise of ``o_pps`` one cycle either side of the predicted edge, so the exact edge cycle has been
checked on the RTL only.
