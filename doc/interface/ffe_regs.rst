Handover registers
==================

The handover region holds the target of the next handover, the request register, two settings and
the status of the unit and of every channel. Offsets are relative to the base of the handover
region (0xC00). Every register is 32 bits wide, and unlisted bits read as zero and ignore writes.

The settings registers drive ``i_cfg`` of ``mrl_ffe`` (type ``mrl_ffe_pkg::ffe_cfg_t``). A
handover copies the target and ``HO_MIN_LEAD`` when its request is accepted, so you can prepare the
next handover while one is running. ``HO_POWER_THRESHOLD`` is read when the fifth prompt sum of a
handover is judged.

Register summary
----------------

====== ===================== ====== ========== ==============================================
Offset Name                  Access Reset      Use
====== ===================== ====== ========== ==============================================
0x00   HO_TARGET             RW     0          PRN, channel, spacing and profile of the next handover
0x04   HO_REQUEST            W      0          start a handover of the target
0x08   HO_MIN_LEAD           RW     1024       minimum lead H of the start sample, in samples
0x0C   HO_POWER_THRESHOLD    RW     0x50000    mean prompt power threshold
0x10   HO_STATUS             R      0x30       start engine state and the refusal a request would get
0x40   HO_CH_STATUS_0        R      0          handover status of channel 0, channel ``c`` at ``0x40 + 4c``
====== ===================== ====== ========== ==============================================

HO_TARGET
---------

====== ========= ==================================================================
Bits   Field     Description
====== ========= ==================================================================
4:0    PRN       PRN minus one of the acquisition result to hand over
11:8   CHANNEL   Channel that takes the result
17:16  SPACING   Correlator spacing of the run (``mrl_pkg::spacing_e``)
21:20  PROFILE   Loop profile of the run
====== ========= ==================================================================

``PRN`` also drives ``o_result_prn``, which selects the result entry that ``mrl_ffe`` checks. The
entry reaches ``mrl_ffe`` two cycles after the selection changes. A write of ``HO_REQUEST`` with
``START`` set that comes before that takes one wait state and is judged on the new entry, so a
request written right after ``HO_TARGET`` always sees its own PRN.

HO_REQUEST
----------

Writing 1 to bit 0 (``START``) pulses ``i_request`` in the completing access cycle. The register
reads as zero. The write is refused with PSLVERR when ``o_refusal`` is not ``REFUSE_NONE`` in the completing cycle,
and then ``i_request`` is not pulsed and nothing changes. A write with bit 0 clear does nothing.

A request is refused for the first of these reasons that holds (``mrl_ffe_pkg::ffe_refusal_e``):

===== ==================== =====================================================================
Code  Name                 Condition
===== ==================== =====================================================================
1     START_BUSY           The start engine still holds the previous request
2     CHANNEL_BUSY         The channel has a handover in progress, is not idle, or its command
                           slot is occupied
3     NOT_DETECTED         The result entry is not valid or not detected
4     XCORR                The entry was demoted by the cross-correlation check
5     UNREFINED            The entry did not finish phase 2
6     STALE                The snapshot start index is 2^26 or more samples (4.1 s) before the
                           request
===== ==================== =====================================================================

HO_MIN_LEAD
-----------

Bits 15:0 hold the minimum lead H. The start sample of the channel is the first code epoch at or
after N(u) + H, where u is the access cycle of the request. The start command is ready at most 210
cycles (42 samples) after the request, so you should keep H at 64 or more. A smaller H, or a command
slot that firmware keeps busy, can give a late start, which fails the handover.

HO_POWER_THRESHOLD
------------------

Bits 31:0 hold the threshold T. A handover fails when the five prompt powers sum to less than
5·T·2^16, that is, when their mean is below T·2^16. A threshold of 0 disables the test.

The reset value 0x50000 (327,680, ``mrl_ffe_pkg::POWER_THRESHOLD_RESET``) is a quarter of the mean
prompt power expected at 42 dB-Hz, the detection level of the requirements, rounded down. It is
derived for the real input format as follows:

* A 2-bit sample takes the values ±1 and ±3. With the usual thresholds at about one standard
  deviation, 68% of noise samples have magnitude 1 and 32% magnitude 3, so the mean square is
  E[x²] = 0.68 + 0.32·9 ≈ 3.54. This quantizer costs a weak signal 0.55 dB (L = 0.88) against an
  unquantized input.
* Every entry of the local oscillator table has c² + s² = 5, in the front end and in the channel, so
  the wiped sample has a squared magnitude of 25·x², or 12.5·x² per component on average.
* The prompt replica is ±64 away from chip edges.
* The noise variance of one component of a 1 ms prompt sum is then
  σ² = 16,368 · 12.5 · 3.54 · 64² ≈ 2.97·10^9, and noise alone gives a mean power of
  2σ² ≈ 5.93·10^9.
* A signal adds 2σ²·(C/N0)·T·L with T = 1 ms. At 42 dB-Hz (C/N0 = 15,849) that is
  5.93·10^9 · 13.96 ≈ 8.28·10^10, so the expected prompt power is about 8.87·10^10.
* A quarter of that is 2.22·10^10, which is T·2^16 for T of about 338,600. The reset value rounds this
  down to 0x50000, a mean power of 2.15·10^10.

The reset threshold is 3.6 times the noise-only power, which a signal of about 34.7 dB-Hz reaches.
The mean of five sums has a spread of about 16% at 42 dB-Hz, so a handover at the detection level
fails the test only when its mean is more than four standard deviations low. A noise-only handover
passes it with a chance below 1 in 10,000. Signal losses that are not counted here (a residual
frequency of 100 Hz costs 0.14 dB and a code error of 0.2 input sample about 0.1 dB) use a small part
of this margin. In the complex input format the noise power of a sample is about twice that of the
real format, so you should double T there to keep the same ratio to the noise-only power.

HO_STATUS
---------

===== ============ ====================================================================
Bits  Field        Description
===== ============ ====================================================================
0     START_BUSY   The start engine holds a request (``o_status.start_busy``)
6:4   REFUSAL      Refusal a request would get in this cycle (``o_refusal``)
===== ============ ====================================================================

``REFUSAL`` is live. After a refused request it tells you the reason, unless something has changed
in between. After reset the register reads 0x00000030 (``REFUSAL`` = ``NOT_DETECTED``), because the
acquisition result table is empty.

HO_CH_STATUS_c
--------------

===== ========= ========================================================================
Bits  Field     Description
===== ========= ========================================================================
1:0   STATE     0 idle, 1 starting, 2 collecting prompt sums (``ffe_state_e``)
6:4   OUTCOME   Outcome of the last handover of the channel (``ffe_outcome_e``)
12:8  PRN       PRN minus one of the last handover of the channel
===== ========= ========================================================================

====== ========== ======================================================================
Code   Outcome    Meaning
====== ========== ======================================================================
0      NONE       No handover finished since the request (or since reset)
1      DONE       The channel was switched to track
2      WEAK       The mean prompt power was under the threshold, the channel was set idle
3      LATE       The start command arrived after its start sample (late start)
4      CANCELLED  The channel went idle, or was started by firmware, during the handover
====== ========== ======================================================================

An accepted request sets ``STATE`` to 1, ``OUTCOME`` to 0 and ``PRN`` to the target PRN.

Interrupts
----------

``INT_STATUS.HANDOVER_DONE`` is set when ``mrl_ffe`` pulses ``o_done`` (outcome DONE), and
``INT_STATUS.HANDOVER_FAILED`` when it pulses ``o_failed`` (outcome WEAK or LATE). A cancelled
handover raises no interrupt, because only firmware can cancel one.
