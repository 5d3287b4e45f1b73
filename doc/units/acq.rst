Acquisition engine design
=========================

``mrl_acq`` is a streaming pipeline around two ``mrl_fft`` engines. The forward engine transforms
either a code replica or a folded block of the snapshot. Its bit-reversed output is multiplied by
the conjugate code spectrum and written into a reorder ping-pong buffer. The inverse engine reads
the other half of that buffer in natural order, one transform behind the forward engine, and its
output is squared and added into the non-coherent accumulator. A sequencer issues the transforms
and makes the decisions. Every stage moves one point per cycle, and the forward engine sees no gap
from one cell to the next.

Modules
-------

======================== ==================================================================
Module                   Function
======================== ==================================================================
``mrl_acq``              Top level, the two ``mrl_fft`` engines, tag queues and drain control
``mrl_acq_ctrl``         Search sequencer: capture and read lock, job issue, phase 2, status
``mrl_acq_plan``         Search settings, cell grid, PRN walk, cell frequencies and job tags
``mrl_acq_capture``      Capture start index, long-integration captures and code drift
``mrl_acq_judge``        Decision side of the sequencer: decisions, candidates, check, table ports
``mrl_acq_decide``       Cell decisions: best cell, ratio test, table write, drain count
``mrl_acq_xcorr``        Cross-correlation check: strong PRNs, guard scan, walk and leak cells
``mrl_acq_xcorr_line``   Replica frequency of a leak cell, toward the nearest line
``mrl_acq_xcorr_decide`` Leak cell queue, leak decisions, moves and table writes of the check
``mrl_acq_leak``         Exact leak compare of the check
``mrl_acq_cand``         Candidate list of phase 1 and its SRAM
``mrl_acq_feed``         Snapshot reads, carrier wipe and fold, code replica, forward input
``mrl_acq_code_gen``     G1 and G2 at 2.048 Msps
``mrl_acq_replica_gen``  Eight replica samples a cycle in place of a snapshot word
``mrl_acq_spectrum``     Code buffer and the conjugate multiply
``mrl_acq_reorder``      Reorder ping-pong buffer and the inverse pre-shift
``mrl_acq_power``        Power, exponent alignment, accumulator and neighbour reads
``mrl_acq_peak``         Six-entry sorted list for the peak and the second peak
``mrl_acq_results``      Result table in one dual-port SRAM, shared by four read ports
``mrl_acq_tag_fifo``     Tag queue beside each engine
``mrl_acq_mul``          Signed multiplier split over two register stages
======================== ==================================================================

Data path
---------

The feeder reads the snapshot group by group. A group is 8 points (one snapshot word), and for a
coherent time of T ms it takes T reads, one per folded millisecond. The word arrives two cycles
after its read from the register at the output of ``mrl_fe`` and is wiped in that cycle. The 8
lanes add their wiped samples into the queue entry that the group reserved with its first read.
That entry holds no finished group while the fold runs, so the fold needs no registers of its own.
A four-entry queue feeds the forward engine at one point per cycle. For T up to 8 the reads keep
ahead of the engine. For T = 10 the engine stalls 2 cycles in every 10, which its valid-driven
stages allow.

The wipe phase of lane 0 is a 39-bit running sum, stepped by 2,048 samples per fold and by 8
samples per group. A second sum, 4 samples ahead, serves lanes 4 to 7, and each lane adds 0, 1, 2
or 3 steps to one of the two, so no multiplier is needed per sample. The wipe makes use of the
symmetry of the table, because a quarter turn of the phase turns the product by −j. Each sample is
split into sign and magnitude (the snapshot never holds −8), turned by the upper two phase bits,
and its 3-bit magnitudes are multiplied by the first-quadrant values 30, 26, 17 and 6. The wiped
values need 10 bits (at most ±301) and the folds 13 bits (at most ±3,010 at T = 10).

The tag of a job is kept from its promotion until its first point leaves the feeder, in a
two-entry queue, and the groups carry only their first, last and code flags. Two entries suffice,
because a cell job has 256 groups and the queue holds four, so only a queued code job and the job
promoted after it can both wait for their first point. ``a_job_bound`` checks this.

A replica cell of the cross-correlation check goes through the same path. The feeder then skips
the snapshot read and takes a word of eight ±1 replica samples from ``mrl_acq_replica_gen``, which
steps G1 and G2 by three or four chips per group. The amplitude of one keeps the products of the
scale cell below the saturation limit.

A code job pushes a single queue entry that makes the emitter run the code generator for 2,048
points. It waits until the read pipeline is empty so that it cannot overtake the last groups of the
previous cell.

The forward output of a code job is written into the code buffer (one ``mrl_ram_1p`` of
1,024 × 64, two points a word, in output order). A cell reads the same word address in the same
order, so the buffer is never written and read in one cycle. The product of 16 × 16 bits is
formed by four ``mrl_acq_mul`` instances, rounded to 16 bits with saturation and written at its
frequency index into the write half of the reorder buffer.

The reorder buffer has two halves of two ``mrl_ram_1p`` banks (1,024 × 32 each), split on the top
index bit. Each half has a state (empty, writing, full, reading). The writer claims an empty half
with the first point of a cell, and the reader starts on a full half in the cycle it sees it full,
with the first read in that same cycle. The reader then finishes its half exactly when the writer
can next need it, so continuous streaming works without a bubble and without sharing a half. The
half also records the largest component magnitude written into it, which sets the inverse
pre-shift.

The accumulator is two ``mrl_ram_2p`` banks of 1,024 × 32, split on index bit 1. The read for the
running sum is made with the inverse output point and the write is made 6 cycles later. The peak
list is final 7 cycles after the last point of a cell, and the two neighbours of the peak (which
differ in bit 1) are then read from both banks in one cycle. The next cell writes its first sum in
that same cycle at the earliest, and the RAM returns the old data for a read of the address being
written, so the neighbours always belong to the finished cell.

Control
-------

For integrations longer than 10 ms the sequencer leaves its issue state before each capture,
requests the capture, waits for the grant, issues the blocks of that capture and releases the
lock once the pipeline is empty. The code drift offset of the capture travels in the tag, and
the power stage adds it to every accumulator address.

The sequencer issues one job per transform to the feeder. The tag of a job (kind, PRN, bin,
frequency, block flags and, later, the pre-shift) travels through two tag queues beside the
engines and reaches the power stage with the data. Cell results arrive at most once per 2,048
cycles and are decided by a small state machine: a strict comparison of exponent-aligned peaks, a
two-stage product for the ratio test, and one table write per PRN and phase. The sequencer counts
cells from issue to decision, and a phase ends when that count is zero and the engines have
drained (the engines are flushed only between transforms).

Cross-correlation check
-----------------------

``mrl_acq_cand`` keeps the candidate list of the PRN being searched in phase 1. Each decided phase 1
cell gets its own ratio test, a shift-and-add product of the second peak and ``detect_ratio`` over
eight cycles. It is then compared with the listed cells for code phase and strength, one candidate
a cycle through one exact compare. The near candidates are deleted one a cycle, and the cell is
inserted behind every candidate at least as strong. The list in flops holds only the order keys of
each candidate (peak, exponent and code phase) and the slot that holds the whole candidate in one
``mrl_ram_1p`` of 512 x 64 (a 1P 512x64 macro), four words each. A kept cell is written into a free
slot straight from the outputs of the power stage, which hold until the next cell, and an assertion
checks that they do. After the last cell of the PRN, word 0 of every slot behind the last candidate
is cleared, so it never passes the ratio test, and the slots of ranks 1 to 3 go into a table of
32 × 6 bits, through which the check reads a candidate by rank. Candidate 0 is never read, because
the check takes it from the entry. The floor of a cell is summed in ``mrl_acq_power`` over the
final sums of its last block, and ``mrl_acq_decide`` keeps the floor of every entry's kept cell in
32 registers of 32 bits.

The check is a separate sequencer, ``mrl_acq_xcorr``, that takes over the job port and the table
ports while ``mrl_acq_ctrl`` waits in its check state. ``mrl_acq_judge`` holds the check beside the
cell decisions and the candidate list and switches the table ports to it. The check runs these
steps.

1. A scan of the table finds q1 and q2.
2. A second scan reads every valid entry and word 0 of its candidates 1 to 3 (peak, exponent and
   ratio flag). It records the last candidate that passes the ratio test and whether any examined
   candidate is checked. When none is, no cell runs.
3. The code spectrum and scale cell of q1, then of q2, are issued.
4. The walk visits every PRN with examined candidates in increasing order. For each candidate it
   reads words 0 and 1 straight into its registers, applies the guard test against q1 and q2 as
   they stand, computes the replica frequency and issues a leak cell. The code job of the PRN goes
   ahead of its first leak cell.
5. After a drain of 32 idle cycles, a last scan sets ``refined`` where phase 2 finished and the
   entry did not move.

A leak cell carries the strong PRN's code phase (``seek``) and the candidate's code phase
(``probe``) in its tag. The replica generator steps G1 and G2 by up to eight chips a cycle to reach
the start, so the feeder can hold a leak cell for up to 128 cycles. The power stage keeps the
largest of the three final sums around ``probe``.

The two constants of the replica frequency are sums of powers of two (16,368 = 2^14 − 2^4 and
262,395 = 2^18 + 2^8 − 2^2 − 1), so the line number and the line frequency are formed with shifts
and adds over four register stages. Two exact compares, one for each strong PRN, serve the search
for q1 and q2, the guard scan and the walk. Each shifts only the power with the larger exponent.

Every leak cell enters a six-entry queue with the candidate's peak, exponent and floor, and a marker
follows the last cell of each PRN. ``mrl_acq_leak`` decides a leak cell 211 cycles after its start,
well inside the 2,048 cycles between two cells. It normalizes each power to a 16-bit mantissa as a
product needs it, forms the three mantissa products and the two margin products by shift and add in
one 40-bit adder, and then subtracts the left side from the sum of the two right-side terms one bit
a cycle, least significant bit first, over 136 bits, because the largest exponent sum is 94. It
reads its inputs while it works, so they must hold until it is done, and an assertion in
``mrl_acq_xcorr_decide`` checks that no new leak cell arrives before then. A marker decides its
PRN. The first examined candidate that is not a leak either leaves the entry as it is, or moves it
(four RAM words are read, and each is laid over the entry's fields as it arrives), or clears
``detected``. A move of q2 changes the entry that later PRNs are checked against, so the walk holds every PRN after
q2 until the marker of q2 has been decided.

Result table
------------

The 32 entries of 251 bits are placed in one ``mrl_ram_2p`` (32 × 251, eight 2P 64 × 32 macros in
synthesis) with a 32-bit valid vector in flops beside it. Writes use the write port and never wait.
The single read port serves four users, each of which keeps the entry it shows and reads the RAM
only when its PRN changes. When two users need the RAM in one cycle, the higher one in this table
reads first.

=========== ===================================================================================
User        What it keeps
=========== ===================================================================================
register    the entry on ``o_result``
handover    the entry on ``o_ffe_result``, sharing a register read of the same PRN
peek        the entry named by the decision stage or the cross-correlation check
issue       the frequency of the PRN being issued in phase 2 and in the new measurement
=========== ===================================================================================

Each user also takes every write to its PRN directly from the write port, so it never shows stale
data and the RAM is never asked to read the word it writes in the same cycle. The peek user is
registered after the RAM, because the 2P macro needs about 5.3 ns from clock to output at the slow
corner and the check compares the entry at once. It therefore shows an entry two cycles after the
entry is named. The check names one PRN at a time and takes the entry once ``o_peek_fresh`` shows
it for that PRN. The decision stage waits for ``o_peek_fresh``, and a job that needs the issue
frequency waits for ``o_issue_ready``. A lost cycle therefore changes only the timing of a search, never its results.

Assertions and proofs
---------------------

Every module ends with concurrent assertions. Among them are the bit-reversed output order, the
code buffer ownership (a cell reads only the complete spectrum of its own PRN), the reorder
ownership (writer and reader never on the same half, the writer claims only an empty half), queue
bounds, the snapshot grant on every read, and the peak list order.

Two properties are also proved with SymbiYosys, each with a cover job that shows it is reachable.

================================ =============================================================
Job                              Property
================================ =============================================================
``reorder_ownership``            Reorder buffer at 8 points with any writer gaps: one writer and
                                 one reader, never on the same half, the writer claims only an
                                 empty half. Proved by k-induction (depth 24).
``code_order``                   Sequencer: every cell job follows the code job of its own PRN
                                 with no other code job between. Proved by k-induction (depth 6).
================================ =============================================================

The ``code_order`` job includes the cross-correlation check. Its candidate SRAM is read through a
port stub of the macro, so the words it returns are free, and an added invariant ties each pending
job of the check to the code job it follows. The code buffer proof covers the order of jobs. The step from job order to buffer contents
(order kept by the tag queues and the engines) is checked in simulation by the
``a_code_owned`` assertion, not proved.

Budget
------

With the cold search settings (32 PRNs, 21 bins of 1,000 Hz, T = 1 ms, N = 1) the step is wider
than 1/(2T), so every bin is searched as 2 sub-bins and phase 1 takes 1,376 transforms (34.4 ms).
In a scratch simulation with two PRNs detected and the check enabled, and a capture model that
finishes when the last sample of the 1 ms capture has arrived, the search ended 2,937,301 cycles
(35.9 ms) after the start, which is 34.9 ms after the snapshot.
With 12 detected PRNs, phase 2 adds 60 transforms (1.5 ms) and the check up to about 34 more
(0.9 ms), which leaves less than 1 ms of the 40 ms target. Without sub-bins the same search took
1,479,316 cycles (18.1 ms). With twelve satellites, one of them at 60 dB-Hz, and the check on,
``acq.cold_timing_check`` in ``make test-acq`` measures 3,001,428 cycles (36.67 ms) after the
snapshot.

Verification done
-----------------

A scratch testbench (not in the repository) ran the engine on synthetic snapshots and compared,
for every point, the forward input, the products, the inverse input and the accumulator, and for
every cell the peak, second peak, neighbours and exponent, with a Python model written from the
interface section. The comparison was exact for T = 1 ms with N = 3, T = 2 ms with N = 5 (blocks
with both pre-shifts), T = 10 ms with 20 sub-bins and phase 2, and T = 1 ms with replica cells
of the cross-correlation check. It used the transforms produced by ``mrl_fft``, so it does not
check the transform arithmetic itself. A full 32-PRN search detected the two stronger of four
synthetic satellites at their code phases and bins, and an abort after 6 PRNs kept 6 valid
unrefined entries. The replica cells of these runs belong to the earlier check, which the
check of the specification has replaced. A long
integration of 30 blocks of 1 ms over three captures (one PRN, one bin, a carrier of 100 kHz so
that the code drifts by 1.4 samples per capture) detected the PRN at its code phase with a
peak 23 times the second peak. With the code Doppler removed from the signal, or reversed, the
peak fell by 40 % and 61 %, which shows the drift offsets are applied with the right sign and
size. A random regression of 18 runs over T, N (including long integrations on one snapshot),
step, span, PRNs, phase 2 and the check matched the Python model for every datapath value and
every result entry. A long search with phase 2 ran 18 captures (3 for the cell, 12 for phase 2 and
3 for the new measurement), and the entry took the start index of the last measurement.
The feeder was last restructured for area (tags per job instead of per group, folds in the queue,
two phase sums and the quadrant-turned wipe). A scratch testbench (not in the repository) ran the
feeder before and after that change side by side, with the snapshot word given one cycle later to
the new one. Over 5 seeds, each with 8 runs of 24 random jobs (cell, code and replica jobs with
random frequency, block and seek) at T = 1, 2, 5 and 10 ms, every snapshot read, every job
handshake, every forward point and the tag at every first point matched cycle for cycle.
The unit bench (``make test-acq``) compares every result entry with its reference model. The
check's tests (``acq.strong_xcorr``, ``acq.strong_with_weak``, their 1 ms variants and
``acq.cold_timing_check``) match it in every entry, and ``acq.exact_random`` runs the check with
random settings. No test aborts a search during the check.

Limitations
-----------

* Long integrations were run only with one bin and one PRN (three captures, with and without
  consistent code Doppler), not over a full grid.
* The sub-bins double the cold search time (see the budget above).
* An abort lets the block being read and one queued block finish.
