Acquisition engine
==================

``mrl_acq`` searches a 10 ms snapshot of the baseband for the PRNs that you enable. A search takes
one snapshot through ``mrl_fe``, then runs every enabled PRN over a grid of Doppler bins by
circular correlation (forward FFT, multiplication by the conjugate code spectrum, inverse FFT) and
writes one result entry per PRN. An optional second phase refines the frequency of every detected
PRN. The transforms are those of ``mrl_fft``, whose arithmetic is given in the FFT section.

Ports
-----

========================= ===== ================ ====================================================
Port                      Dir   Type or width    Description
========================= ===== ================ ====================================================
``i_cfg``                 in    ``acq_cfg_t``    Search settings, copied when a search starts
``i_start``               in    1                Start a search, ignored while ``o_busy`` is high
``i_abort``               in    1                Abort the running search, ignored when idle
``o_busy``                out   1                A search is running
``o_done``                out   1                One-cycle pulse when a search ends or is aborted
``o_status``              out   ``acq_status_t`` Progress and sticky flags of the search
``i_bb_valid``            in    1                Baseband strobe from ``mrl_fe``
``i_bb_index``            in    64               Index of the sample at ``i_bb_valid``
``o_snap_capture``        out   1                Capture request to ``mrl_fe``
``o_snap_start_index``    out   64               First sample of the capture
``o_snap_ms``             out   4                Capture length L in ms
``o_snap_cancel``         out   1                Releases the requested capture after an abort
``i_snap_refused``        in    1                The request was refused
``i_snap_busy``           in    1                A capture is armed or running
``i_snap_done``           in    1                The capture is complete
``o_snap_read_lock``      out   1                Read lock request
``i_snap_read_granted``   in    1                The snapshot belongs to ``mrl_acq``
``o_snap_rd_en``          out   1                Snapshot read
``o_snap_rd_addr``        out   12               Snapshot word address
``i_snap_rd_data``        in    64               Word read two cycles before
``i_result_prn``          in    5                PRN index (PRN minus one) of the register read port
``o_result``              out   ``acq_result_t`` Entry of ``i_result_prn`` in the previous cycle
``i_ffe_result_prn``      in    5                PRN index of the handover read port
``o_ffe_result``          out   ``acq_result_t`` Entry of ``i_ffe_result_prn``, see the result table reads
========================= ===== ================ ====================================================

The types are defined in ``mrl_acq_pkg``. The register fields that drive ``i_cfg`` and show
``o_status`` and the result entries are given in the acquisition register section.

Result table reads
------------------

The result table is held in a dual-port SRAM with one write port and one read port. The register
port and the handover port each keep a copy of the entry they show, so the RAM is read only when
``i_result_prn`` or ``i_ffe_result_prn`` changes. ``o_result`` in cycle c + 1 is the entry of
``i_result_prn`` as it stands after every write up to and including cycle c. This latency of one
cycle holds during a search too, because a change of either PRN takes the RAM read port before the
search does. The handover port is registered once more after the RAM, because the macro's read
access (about 5.2 ns at the slow corner) leaves too little of the cycle for the request check.
``o_ffe_result`` in cycle c + 2 is the entry of ``i_ffe_result_prn`` as it stands after every write
up to and including cycle c, and ``o_ffe_result_fresh`` is high from then on while
``i_ffe_result_prn`` stays the same. The handover port waits one more cycle when
``i_result_prn`` moves to a different PRN in the same cycle. In ``mrl_top`` both PRNs are set by
register writes, so they never change in the same cycle.

When a write of an entry and a read of the same entry meet in one cycle, the write comes first and
the read returns the new entry. An entry that has not been written since the last start reads as
all zeros.

Search sequence
---------------

A search starts when ``i_start`` is high while ``o_busy`` is low. ``o_busy`` is high from the next
cycle to the cycle of the ``o_done`` pulse, and low from the cycle after it. At the start every result entry becomes invalid
(reads return all zeros), and the sticky status flags and ``detected_count`` are cleared.

The search then runs these steps.

1. The Doppler grid is set up as described in the next section.
2. The snapshot is captured. With T the coherent time in ms and N the non-coherent count, each cell
   uses N blocks of T ms. When T·N is at most 10 ms, one capture of L = N·T ms serves the whole
   search. ``mrl_acq`` requests it at the first baseband strobe after set-up at which
   ``i_snap_busy`` is low, naming the sample index ``i_bb_index`` + 16 as the start. A refused
   request is repeated at the next strobe with a new start index and sets ``capture_error``. The
   index that was accepted is the snapshot start index of every entry. Longer integrations are
   described in their own section below.
3. The read lock is raised and the search waits for the grant.
4. Phase 1 runs the enabled PRNs in increasing order. For each PRN the code spectrum is computed,
   then the cells of the grid are searched in order, each with B blocks. When the last cell of a
   PRN has been decided, its entry is written with ``valid`` set.
5. Phase 2 runs when ``refine_enable`` is set and at least one PRN was detected. It visits the
   detected PRNs in increasing order. Each gets its code spectrum again and four more cells.
6. In a long integration, every detected PRN is measured again on fresh captures.
7. The cross-correlation check runs when ``xcorr_enable`` is set.
8. The read lock is released and ``o_done`` pulses.

Doppler grid
------------

Let h be ``bin_half_count`` limited to 40, and let Δ be the bin step in carrier NCO units
(65,599, 131,197 or 262,395 for 250, 500 and 1,000 Hz). When Δ is wider than 1/(2T), every bin is
searched as S sub-bins, so that no frequency between bins falls in a null of the coherent
integration. Cell c, from 0 to (2h + 1)·S − 1, has the frequency

F(c) = ``doppler_center`` − h·Δ − O + c·D

as a signed 32-bit value in the unit of the channel carrier step, and belongs to bin ⌊c/S⌋. The
sub-bin count S, spacing D, offset O and the phase 2 offset d come from this table. Every
combination that is not listed has S = 1, D = Δ, O = 0 and d = 13,120, 26,239 or 52,479
(0.2 step).

====== ========= ==== ======== ======== =======
T (ms) Step (Hz) S    D        O        d
====== ========= ==== ======== ======== =======
1      1,000     2    131,198  65,599   26,240
2      500       2    65,599   32,799   13,120
2      1,000     4    65,599   98,398   13,120
5      250       3    21,866   21,866   4,373
5      500       5    26,239   52,478   5,248
5      1,000     10   26,240   118,080  5,248
10     250       5    13,120   26,240   2,624
10     500       10   13,120   59,040   2,624
10     1,000     20   13,120   124,640  2,624
====== ========= ==== ======== ======== =======

Code replica
------------

The code of a PRN is generated at 2.048 Msps from G1 and the seed ``mrl_pkg::g2_seed``, with the
chip rule of the channels (G1 all ones and G2 at the seed at chip 0, chip value bit
g1[9] xor g2[9]). Sample k (0 to 2,047) of the replica holds chip ⌊(2k + 1)·1023 / 4096⌋, the chip
in effect at the middle of the sample. The forward transform of the code is fed with
re = +16,383 for chip bit 0 and −16,383 for chip bit 1, and im = 0, with no pre-shift. Its output
C[f] is the code spectrum.

Carrier wipe and fold
---------------------

Block j (0 to N − 1) of a cell covers snapshot samples s = j·T·2048 + m for m = 0 to T·2048 − 1.
Snapshot sample s is the 4+4-bit value (x_i, x_q) at bits 8(s mod 8) + 7 to 8(s mod 8) of word
⌊s/8⌋, as given in the snapshot format of the front end. The front end never writes −8 into
either part, and ``mrl_acq`` relies on it.

The wipe phase is a 39-bit value that restarts at zero with every block. With F the cell frequency
sign-extended to 39 bits, the phase step is inc = (1023·F) mod 2^39, and sample m of the block has
phase φ(m) = (m·inc) mod 2^39. The phase is continuous over the T ms folded into one block.
The table index is p = φ(m)[38:35], and

* w_i(m) = x_i·c(p) + x_q·s(p),
* w_q(m) = x_q·c(p) − x_i·s(p),

with c and s from this table (s(p) = c((p − 4) mod 16)).

========== ==================
p          c(p)
========== ==================
0, 15      30
1, 14      26
2, 13      17
3, 12      6
4, 11      −6
5, 10      −17
6, 9       −26
7, 8       −30
========== ==================

The fold adds the T ms of the block onto 2,048 points, fold[k] = Σ w(t·2048 + k) over t = 0 to
T − 1, separately for I and Q. The forward transform is fed with fold[k] shifted left by G bits,
with G = 5, 4, 3 and 2 for T = 1, 2, 5 and 10 ms, and with no pre-shift. Its output is X[f].

Conjugate multiply
------------------

For every frequency index f the product of X[f] and the conjugate of C[f] is formed exactly:

* P_re = X_re·C_re + X_im·C_im,
* P_im = X_im·C_re − X_re·C_im.

Each part is rounded and scaled as Y = ⌊(P + 4) / 8⌋ and then limited to −32,767 to +32,767. A
limited value sets the sticky ``saturated`` status flag. The values Y[f] of one block are kept in
frequency order for the inverse transform.

Inverse transform and power
---------------------------

Let M be the largest magnitude of Y_re[f] and Y_im[f] over the block. The inverse transform reads Y[f]
for f = 0 to 2,047 with the pre-shift σ = 0 when M < 2^14 and σ = 1 otherwise. Its output z[n] at
index n (``o_index``) gives the power p[n] = ⌊(z_re[n]^2 + z_im[n]^2) / 16⌋.

Non-coherent accumulation
-------------------------

Every block has the power exponent e = 2σ, and every cell keeps one exponent E for its 2,048 sums
A[n]. The first block of a cell sets E = e and A[n] = p[n]. A later block sets E' = max(E, e),
A[n] = ⌊A[n] / 2^(E' − E)⌋ + ⌊p[n] / 2^(E' − e)⌋ and then E = E'. The power of the cell at code
phase n is A[n]·2^E on a scale common to every cell of the search.

Peaks and detection
-------------------

After the last block the cell has these values:

* the peak index n* is the index of the largest A[n], the lowest index on a tie,
* the peak is A[n*],
* the second peak is the largest A[n] whose circular distance from n* is more than 2 samples,
  that is (n − n*) mod 2048 between 3 and 2045,
* the neighbours are A[(n* − 1) mod 2048] (``peak_before``) and A[(n* + 1) mod 2048]
  (``peak_after``).

The best cell of a PRN starts as cell 0. A later cell replaces it when its peak is strictly
stronger, comparing A·2^E. A PRN is detected when its best cell has a peak above zero and
32·peak ≥ ``detect_ratio``·second peak, computed without rounding.

Phase 2
-------

Let d be the phase 2 offset of the grid table, which is 0.2 of the cell spacing D. A detected PRN
with phase 1 frequency F gets four cells at
F − 2d, F − d, F + d and F + 2d, in that order, each processed exactly like a phase 1 cell. Starting
from the phase 1 result, each cell in turn replaces the kept result when its peak is strictly
stronger. When the fourth cell is decided, the entry is rewritten with the code phase, frequency,
peak, second peak, neighbours and exponent of the kept result, and ``detected`` and ``bin``
unchanged. ``refined`` is set at this point only when ``xcorr_enable`` is clear.

Cross-correlation check
-----------------------

The check decides whether a weak PRN's detection is the leak of a stronger detected PRN into its
cells, and it lets a weak satellite that such a leak hides be reported. It follows phase 2, or
phase 1 when ``refine_enable`` is clear, and is skipped after an abort. Below, P, E, n and f are the
peak, exponent, code phase and frequency of an entry or a candidate, μ is the floor of a candidate,
G is ``guard_steps`` and M is ``xcorr_margin``.

Candidates
~~~~~~~~~~

Phase 1 keeps a list of up to four candidate cells per PRN, strongest first. Two cells are near
when (n − n') mod 2048 is 0, 1, 2, 2046 or 2047. When a cell of the PRN is decided:

* if listed candidates are near it, it replaces all of them when it is strictly stronger than each
  (comparing A·2^E at the peak), and it is discarded otherwise,
* if none is near, it is added when the list holds fewer than four candidates, or when it is
  strictly stronger than the last one, which is then dropped.

A cell is inserted behind every candidate that is at least as strong, so candidate 0 is always the
best cell of the PRN. A candidate keeps the code phase, frequency, bin, peak, second peak,
neighbours and exponent of its cell, and its floor μ = ⌊(Σ A[n]) / 2048⌋ over the 2,048 sums of
the cell. A candidate passes the ratio test when its peak is above zero and
32·peak ≥ ``detect_ratio``·second peak. The candidates cannot be read by firmware.

For the check, candidate 0 of a PRN is its entry after phase 2 (or after the new measurement of a
long search), with the floor of that cell, and it passes the ratio test when the entry is detected.
The examined candidates of a PRN are those from candidate 0 up to the last one that passes the
ratio test. A PRN without an entry or with no passing candidate has none.

Strong PRNs and replica cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. The strong PRNs are q1, the detected PRN with the strongest peak (comparing P·2^E, the lowest
   PRN on a tie), and q2, the strongest of the others.
2. An examined candidate c of PRN p is checked against a strong PRN q when q is not p and
   P_q·2^(E_q) > P_c·2^(E_c + G).
3. A replica cell is one block of T ms processed exactly like a phase 1 cell, except that the
   snapshot samples are replaced by a clean replica of a PRN r. Sample m of the block has
   x_i = +1 for chip bit 0 and −1 for chip bit 1 of replica sample (m mod 2048) of PRN r, and
   x_q = 0. The scale cell of q uses r = q, the code spectrum of q and F = 0, and gives the peak
   S_q and exponent E_S. The leak cell of c and q uses the code spectrum of p, the frequency F_R
   given below, and the replica of q delayed to q's code phase, so that sample m holds replica
   sample ((m − n_q) mod 2048) of q. It gives the sums R[n] with exponent E_R.
4. The cells run in this order: the code spectrum and scale cell of q1, then those of q2 when q2
   exists, then for each PRN p in increasing order that has a checked candidate, the code spectrum
   of p followed by the leak cells of its examined candidates in order, each against q1 and then q2
   where it is checked against that PRN. No cell runs when no candidate is checked.

Leak prediction
~~~~~~~~~~~~~~~

The product of two codes with a 1 ms period has its power only on lines 1 kHz apart. At T = 10 ms
a cell sees mainly one line, and the code-phase profile of one line does not change with frequency,
but its level falls to a null 100 Hz from the line. The leak cell is therefore run at the frequency
difference moved toward the nearest line by at most the frequency uncertainty u of q. With
Δ = f_c − f_q (32-bit wrap, signed),

* l = ⌊(Δ·16,368 + 2^31) / 2^32⌋ is the nearest line,
* e = Δ − 262,395·l,
* u = ⌊d/2⌋ when ``refine_enable`` is set and ⌊D/2⌋ otherwise, with d and D from the grid table,
* F_R = 262,395·l when −u ≤ e ≤ u, F_R = Δ − u when e > u, and F_R = Δ + u when e < −u.

The replica must start at q's code phase rather than be shifted after the correlation, because
the wipe is not periodic within the block when the difference lies off a line. The predicted level
is read at the candidate's own code phase, L = max(R[(n_c − 1) mod 2048], R[n_c],
R[(n_c + 1) mod 2048]), so that an error of one sample in either code phase is covered. The
predicted leak in the candidate's cell is P_q·2^(E_q)·L·2^(E_R) / (S_q·2^(E_S)).

Decision
~~~~~~~~

For a power v, k(v) is the number of its significant bits above bit 15 (0 when v < 2^16) and
m(v) = ⌊v / 2^k(v)⌋. The candidate c is a leak of q when

16·m(P_c)·m(S_q)·2^(E_c + E_S + k(P_c) + k(S_q)) ≤
M·(m(P_q)·m(L)·2^(E_q + E_R + k(P_q) + k(L)) + m(S_q)·m(μ_c)·2^(E_S + E_c + k(S_q) + k(μ_c))),

computed exactly. That is, the candidate is a leak when its peak is at most M/16 times the
predicted leak plus its own floor. The floor term carries the noise of the N sums, which the
noise-free replica cannot predict. A candidate that is checked against no strong PRN is not a leak,
and a candidate is a leak when it is a leak of q1 or of q2.

The examined candidates of each PRN are then taken in order, and the first one that is not a leak
decides:

* candidate 0, or no examined candidate: the entry is unchanged,
* candidate i > 0 that passes the ratio test: the entry takes the code phase, frequency, bin, peak,
  second peak, neighbours and exponent of candidate i, with ``detected`` and ``xcorr`` set,
* candidate i > 0 that fails the ratio test, or every examined candidate a leak: the entry keeps its
  fields, with ``detected`` cleared and ``xcorr`` set.

When every leak cell is decided, each PRN whose phase 2 finished and whose entry did not move to
another candidate has ``refined`` set. An entry that moved to candidate i > 0 has the phase 1
frequency of that cell and stays unrefined, so a handover refuses it.

M must be at least 128 when N = 1. The largest of 2,048 noise sums of one block is about
ln 2048 ≈ 7.6 times their mean, so with a smaller margin a noise peak in a cell next to a leak is
not explained and, once the leaks ahead of it are skipped, can pass a low ``detect_ratio``. With
M = 128 a real satellite is kept when its peak exceeds 8 times the predicted leak at its own code
phase plus its floor, which a satellite 20 dB below a 60 dB-Hz one meets at T = 10 ms and N = 1.

Limits
~~~~~~

* A candidate within 2 samples of a stronger cell of the same PRN is not kept, so a weak satellite
  at the code phase of a stronger leak of its own PRN is lost.
* Only four candidates are kept, so a weak satellite behind four or more leaks of its PRN is lost.
* Only the two strongest detected PRNs are predicted. The leak of a third strong PRN is not
  recognized.
* A weak candidate that is reached after leaks has its own ratio test at ``detect_ratio``, so each
  leak that is skipped gives noise one more chance to pass.
* At short coherent times a leak reaches cells up to about 1/T from its line, at about the level of
  a satellite 20 dB below the strong one. At T = 1 ms and N = 10 such a satellite at 42 dB-Hz can
  lie under the leak's peak in its own cell, so it is kept in no candidate, and its sum of about
  5 floors is under the M/16 = 8 floors that M = 128 demands. The check does not report it.
* In a long search every cell of phase 1 has its own captures, and the strong PRN's code phase is
  taken from its new measurement, so the lag between the two is not exact (up to about 1.6 samples
  of code drift over 0.3 s at the largest code Doppler).

Result entry
------------

==================== ======= ============================================================
Field                Bits    Description
==================== ======= ============================================================
``valid``            1       The entry was written during the last search
``detected``         1       The reported cell passed the ratio test and is not a leak
``refined``          1       Phase 2 finished, and the check too when enabled
``xcorr``            1       The check found a leak in the PRN's best cell (with ``detected``
                             set, the entry moved to a weaker candidate)
``code_phase``       11      n* of the kept result, in 2.048 Msps samples
``frequency``        32      Signed frequency of the kept result, carrier NCO units
``bin``              7       Bin of the best phase 1 cell, or of the reported candidate
``peak``             32      A[n*] of the kept result
``second_peak``      32      Second peak of the kept result
``peak_before``      32      A[(n* − 1) mod 2048]
``peak_after``       32      A[(n* + 1) mod 2048]
``exponent``         5       E of the kept result
``snap_start_index`` 64      Sample index of the first snapshot sample
==================== ======= ============================================================

A code phase n means that the code epoch (chip 0) of the signal lies at snapshot sample
n + k·2048 for whole k, to within half a sample. The two neighbours let you interpolate the code
phase to a fraction of a sample.

Long integrations
-----------------

When T·N is more than 10 ms, no capture is taken at the start. Instead each cell takes its blocks
from its own captures of 10 ms (``o_snap_ms`` = 10), B_c = ⌊10/T⌋ blocks from each, and the last
capture of the cell supplies the blocks that remain. Block j of a capture covers snapshot samples
from j·T·2048, as above. The first capture of a cell is requested at the first strobe at which
``i_snap_busy`` is low, with the start index ``i_bb_index`` + 16. Capture k of the cell starts
exactly 11·16,368·k samples after the first, so every capture begins a whole number of
milliseconds later. The read lock is held from the grant of a capture until its last block has
been read. Cells run one at a time, and a cell starts its first capture only after the previous
cell has been decided.

The code drifts between captures by the code Doppler of the cell. Lag n of a block from capture k
is added at accumulator index (n + δ_k) mod 2048, with

δ_k = ⌊(F·1870·k + 2^34) / 2^35⌋

computed exactly with F the signed cell frequency. The factor 1870 is 11 ms times 170, and
170/2^35 samples per ms and carrier NCO unit is the carrier-aided code Doppler (F over 1540) to
within 0.2 %. The peak index therefore refers to the first capture of the cell, and the snapshot
start index of the entry is the start of that capture.

A refused capture other than the first of a cell breaks the spacing. The cell then starts again
from a new first capture, and ``capture_error`` is set.

After phase 2 (or phase 1 when ``refine_enable`` is clear) a long search measures every detected
PRN again, in increasing order, with its code spectrum and one cell at the frequency of its
entry, on new captures. The entry then takes the code phase, peak, second peak, neighbours,
exponent and snapshot start index of that cell, whatever their level, and keeps its flags, bin
and frequency. The code phase of every entry of a long search therefore refers to a capture made
after the search proper. The status shows phase 5 during this step.

Abort
-----

``i_abort`` during a search stops the issue of new blocks. The block being read, and at most one
block already queued behind it, are still processed, and every cell whose last block was issued is
decided as usual. The partial cell is discarded. Entries of PRNs whose phase 1 finished stay valid,
and ``refined`` is set only where phase 2 finished (and, with ``xcorr_enable`` set, where the
whole check finished). An abort before the capture is accepted
ends the search at once. ``o_done`` pulses when the pipeline is empty, and ``aborted`` is set in the
status until the next start.

An abort taken while a capture has been requested and is not yet done (the wait after the first
capture request, or after the request of a long-integration capture) raises ``o_snap_cancel`` for
one cycle, in the cycle after the abort leaves that wait. A capture that is still armed is then
released, so a search started at once captures without waiting for the old start sample. A capture
that has already started runs to its end, and the next search waits for it as for any busy snapshot.

Timing
------

Each transform occupies the forward engine for 2,048 cycles, and a fold of T = 10 ms needs 10
snapshot reads per 8 points, so it takes 2,560 cycles. In phases 1 and 2 the forward engine runs
without a gap from cell to cell, and the inverse engine follows one transform later. A PRN of
phase 1 takes (1 + (2h + 1)·S·B) transforms, and a detected PRN in phase 2 takes 1 + 4·B more.

For the cold search of the requirements (32 PRNs, 21 bins at 1,000 Hz, T = 1 ms, N = 1), S is 2,
so phase 1 is 1,376 transforms (34.4 ms). Each detected PRN adds 5 transforms in phase 2. A long
integration runs at the signal rate, so each of its cells takes about 11 ms per capture. The check adds
2 transforms per strong PRN and 1 plus the number of leak cells per checked PRN, and it waits in
three places. A leak cell can start up to 128 cycles late while its replica generator seeks the
start of the code. The walk holds the next PRN while the six-entry queue of undecided leak cells is
full, so a code job can start a few hundred cycles late. When q2 has examined candidates of its own,
the PRNs after q2 wait until q2's leak cells are decided, which adds about three transforms. The
capture adds L ms plus the 16-sample lead, and the pipeline adds about three transforms (about
6,300 cycles) after the last cell of each phase, because that cell still passes the inverse
transform, the power stage and its decision.

Not implemented
---------------

A phase 2 cell or a measurement cell of a long search that is aborted leaves its entry as it was
before that cell.
