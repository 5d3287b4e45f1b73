Acquisition registers
=====================

The acquisition region holds the search settings, a control register, the search status and a
window onto the result table. Offsets are relative to the base of the acquisition region in the
register map. Every register is 32 bits wide, and unlisted bits read as zero and ignore writes.

The settings registers feed ``mrl_acq`` through ``i_cfg`` (type ``mrl_acq_pkg::acq_cfg_t``).
``mrl_acq`` copies ``i_cfg`` when a search starts, so you can write the settings of the next search
while one is running.

Register summary
----------------

====== =================== ====== ===== ===============================================
Offset Name                Access Reset Use
====== =================== ====== ===== ===============================================
0x00   ACQ_CONTROL         W      0     start or abort a search
0x04   ACQ_PRN_MASK        RW     0     PRNs to search
0x08   ACQ_CONFIG          RW     0     coherent time, step, sums, span, options
0x0C   ACQ_CENTER          RW     0     Doppler center of the grid
0x10   ACQ_DETECT          RW     0     detection ratio and cross-correlation settings
0x14   ACQ_STATUS          R      0     search progress
0x18   ACQ_RESULT_PRN      RW     0     PRN shown in the result window
0x20   ACQ_RESULT_FLAGS    R      0     flags, bin and exponent of the selected entry
0x24   ACQ_RESULT_CODE     R      0     code phase of the selected entry
0x28   ACQ_RESULT_FREQ     R      0     frequency of the selected entry
0x2C   ACQ_RESULT_PEAK     R      0     peak power
0x30   ACQ_RESULT_SECOND   R      0     second peak power
0x34   ACQ_RESULT_BEFORE   R      0     power one sample before the peak
0x38   ACQ_RESULT_AFTER    R      0     power one sample after the peak
0x3C   ACQ_RESULT_START_LO R      0     snapshot start index, low word
0x40   ACQ_RESULT_START_HI R      0     snapshot start index, high word
====== =================== ====== ===== ===============================================

ACQ_CONTROL
-----------

===== ======= ===================================================================
Bits  Field   Description
===== ======= ===================================================================
0     start   Write 1 to start a search. Refused with PSLVERR while ``o_busy`` is high.
1     abort   Write 1 to abort the running search. Ignored when idle.
===== ======= ===================================================================

A write with both bits set is treated as an abort. The register reads as zero. ``start`` drives
``i_start`` and ``abort`` drives ``i_abort`` for one cycle.

ACQ_PRN_MASK
------------

Bit ``k`` enables PRN ``k + 1`` (field ``prn_mask``). A search with an empty mask finishes at once
and leaves every result entry invalid.

ACQ_CONFIG
----------

======= ======================= ================================================================
Bits    Field                   Description
======= ======================= ================================================================
1:0     coherent                Coherent time T: 0 = 1 ms, 1 = 2 ms, 2 = 5 ms, 3 = 10 ms
3:2     doppler_step            Bin step: 0 = 250 Hz, 1 = 500 Hz, 2 = 1,000 Hz, 3 behaves as 2
9:4     noncoherent_minus_one   Non-coherent count N minus one (N = 1 to 64)
15:10   bin_half_count          Bins on each side of the center (0 to 40), values above 40 act as 40
16      refine_enable           Run phase 2 on detected PRNs
17      xcorr_enable            Run the cross-correlation check after phase 2
======= ======================= ================================================================

The search covers ``2 * bin_half_count + 1`` bins. The cold search of the requirements is
``coherent = 0``, ``doppler_step = 2``, ``noncoherent_minus_one = 0`` and ``bin_half_count = 10``.

ACQ_CENTER
----------

Signed 32-bit Doppler center (field ``doppler_center``) in carrier NCO units, the unit of the
channel carrier step. One unit is 16.368 MHz / 2^32 (about 3.81 mHz). The bin steps in the same
unit are 65,599 (250 Hz), 131,197 (500 Hz) and 262,395 (1,000 Hz).

ACQ_DETECT
----------

====== ============= ====================================================================
Bits   Field         Description
====== ============= ====================================================================
7:0    detect_ratio  Ratio of peak to second peak power, unsigned with 5 fraction bits
11:8   guard_steps   Cross-correlation guard G in 3 dB steps (power ratio 2^G)
23:16  xcorr_margin  Margin over the predicted leak plus the floor, 4 fraction bits
====== ============= ====================================================================

A PRN is detected when ``32 * peak >= detect_ratio * second_peak``.

ACQ_STATUS
----------

======= =============== ==================================================================
Bits    Field           Description
======= =============== ==================================================================
0       busy            A search is running
1       aborted         The last search ended by an abort
2       capture_error   The front end refused the snapshot capture of the last search
3       saturated       A product was saturated before the reorder buffer in the last search
6:4     phase           0 idle, 1 capture, 2 search, 3 phase 2, 4 cross-correlation check,
                        5 new measurement of a long search
12:8    prn             PRN index (PRN minus one) of the cell in progress
22:16   bin             Bin of the cell in progress, 0 is the lowest frequency
29:24   detected_count  PRNs detected so far in this search
======= =============== ==================================================================

The register is driven by ``o_status``. Bits 1 to 3 and ``detected_count`` are cleared when a
search starts. ``prn`` and ``bin`` are undefined while no cell is in progress.

Result window
-------------

``ACQ_RESULT_PRN`` (bits 4:0) selects the entry of PRN ``ACQ_RESULT_PRN + 1`` and drives
``i_result_prn``. ``o_result`` follows the selection with a fixed latency of one cycle, also while a
search runs, so the register block must register the selection at least one cycle before it
returns a result word. A result word read in cycle c shows every write to the entry up to cycle
c − 1. The high word of the
start index is latched when the low word is read. Every result word of an entry that no search has
written since reset reads 0, and so does ``ACQ_RESULT_START_HI`` before the first read of the low
word.

ACQ_RESULT_FLAGS:

======= =========== ==================================================================
Bits    Field       Description
======= =========== ==================================================================
0       valid       The entry was written by the last search
1       detected    The ratio test passed and the PRN was not demoted
2       refined     Phase 2 finished, and the cross-correlation check too when enabled
3       xcorr       The check found a leak in the best cell of the PRN
14:8    bin         Bin of the best phase 1 cell
20:16   exponent    Power exponent of the entry
======= =========== ==================================================================

The other result words hold the fields of the same name in ``acq_result_t``: ``code_phase``
(bits 10:0, in 2.048 Msps samples), ``frequency`` (signed, carrier NCO units), ``peak``,
``second_peak``, ``peak_before``, ``peak_after`` and ``snap_start_index``. The meaning of every
field is given in the acquisition interface section.
