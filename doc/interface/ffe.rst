Fine frequency and handover
===========================

``mrl_ffe`` hands one acquisition result to one idle channel. It computes the first code epoch
that lies at least H samples ahead, starts the channel there in acquire mode, takes the five 1 ms
prompt sums that follow, refines the carrier frequency from their phase steps and switches the
channel to track 1,024 samples after the last sum. This section gives every rule you need to
predict the start command, the update and the status exactly. All numbers are integers,
``>>>`` is an arithmetic right shift, and ``floor`` rounds toward minus infinity.

Ports
-----

==================== ===== ==========================================================================
Port                 Dir   Description
==================== ===== ==========================================================================
``i_cfg``            in    target and settings (``mrl_ffe_pkg::ffe_cfg_t``)
``i_request``        in    one-cycle request, sent only when ``o_refusal`` is ``REFUSE_NONE``
``o_refusal``        out   refusal a request would get in this cycle, combinational
``o_status``         out   start engine busy and the live refusal
``o_ch_status``      out   per-channel state, outcome and PRN
``o_done``           out   one-cycle pulse when a handover switched its channel to track
``o_failed``         out   one-cycle pulse when a handover failed (weak or late)
``i_bb_valid``       in    baseband strobe
``i_bb_index``       in    index of the sample at ``i_bb_valid``
``o_result_prn``     out   result entry to read (``i_cfg.prn``), to ``i_ffe_result_prn`` of ``mrl_acq``
``i_result``         in    that entry, one cycle later
``o_cmd_valid``      out   one-cycle pulse with ``o_cmd`` (``CMD_START`` or ``CMD_IDLE``)
``o_cmd``            out   channel command
``i_cmd_busy``       in    command slot occupied, per channel
``o_upd_valid``      out   one-cycle pulse with ``o_upd`` (``UPD_TRACK``)
``o_upd``            out   scheduled update
``i_mbox_acquire``   in    pending acquire-mode dumps, per channel
``o_mbox_sel``       out   channel whose mailbox is read
``i_mbox``           in    mailbox entry of ``o_mbox_sel``
``o_mbox_pop``       out   one-cycle pulse that clears the mailbox of ``o_mbox_sel``
``i_ch_status``      in    channel mode and run tag
``i_went_idle``      in    per-channel pulse when a channel becomes idle
``i_late_start``     in    per-channel pulse when a start came too late
``o_init_valid``     out   one-cycle pulse with ``o_init``, in the cycle of ``o_upd_valid``
``o_init``           out   starting rates for ``mrl_loop`` (channel, tag, carrier and code step)
==================== ===== ==========================================================================

Request
-------

A request in cycle u is refused for the first reason in this list that holds in cycle u, and it is
accepted otherwise:

1. ``START_BUSY``, the start engine holds an earlier request (``o_status.start_busy``).
2. ``CHANNEL_BUSY``, channel ``i_cfg.channel`` has a handover in progress (state not idle), its
   ``i_ch_status`` mode is not idle, its ``i_cmd_busy`` bit is set, or its ``i_went_idle`` bit is
   high.
3. ``NOT_DETECTED``, the entry ``i_result`` is not ``valid`` or not ``detected``.
4. ``XCORR``, the entry has its ``xcorr`` flag set.
5. ``UNREFINED``, the entry is not ``refined``.
6. ``STALE``, N(u) − S is 2^26 (4.1 s) or more, taken as an unsigned 64-bit difference, where S
   is the entry's ``snap_start_index``. A snapshot start after N(u) is therefore stale too. An older
   snapshot is of no use, because a residual of 100 Hz moves the code by 0.065 chip a second.

An accepted request copies ``i_cfg`` (PRN, channel, spacing, profile and H = ``min_lead``) and the
entry, sets the channel state to starting, its outcome to none and its PRN to ``i_cfg.prn``. The
power threshold is not copied. It is read when the fifth sum is judged.

Start command
-------------

Let p be the entry's ``code_phase``, y0, yb and ya its ``peak``, ``peak_before`` and
``peak_after``, F its ``frequency`` (signed), S its ``snap_start_index``, and E0 = N(u) + H.

Code rate. ``A = floor(F * 43577 / 2^26)`` is the code Doppler (1/1540 of the carrier Doppler) in
code NCO units, and the code step is ``K = 2^28 + A``. The magnitude of F must not exceed
100,924,327 (about 384 kHz), so that ``abs(A)`` stays below 2^16.

Fraction of the peak. ``isqrt`` is the integer square root (floor).

* m0 = isqrt(y0), mb = isqrt(yb), ma = isqrt(ya)
* hi = max(ma, mb), lo = min(ma, mb), top = max(m0, hi)
* q9 = floor(512 * (hi − lo) / (2 * (top − lo))), or 0 when top = lo
* q = floor((q9 + 1) / 2), which is between 0 and 128
* X = 256·p + q when ma > mb, and X = 256·p − q otherwise

X is the peak position in 1/256 of a 2.048 Msps sample. The formula is exact for a triangular
correlation of the magnitudes, which is why the square roots are taken.

Epoch offset. ``T = 1023 * X`` is the position of chip 0 of the code after S, in units of
2^-15 input sample. The inputs of output k of the resampler span S + k·1023/128 to
S + (k + 1)·1023/128 on average, and the acquisition replica of output k is centred on chip
(k + 0.5)·1023/2048, so the two half-output offsets cancel. Positions follow the channel convention,
in which sample n lies at its code phase, so an epoch between samples n − 1 and n is placed at
n − 0.5 when the signal holds chip 0 from sample n on.

Code period, in units of 2^-32 input sample:

``P = 16368 * (2^32 − 16·A) + floor(16368 * A^2 / 2^24)``

This is 16,368·2^28/K to second order in A/2^28.

First epoch at or after E0. Let ``L = E0 − S``, which is less than 2^27 for an accepted request.

* j0 = max(0, floor(4100 * L / 2^26) − 2)
* E = T·2^17 + j0·P
* while E < L·2^32, E = E + P

j0 never overshoots, and the loop adds P at most 6 times.

The command is ``CMD_START`` with these fields:

================= =====================================================================
Field             Value
================= =====================================================================
``channel``       ``i_cfg.channel`` of the request
``mode``          ``MODE_ACQUIRE``
``g2_seed``       ``mrl_pkg::g2_seed(prn)``
``start_index``   S + ceil(E / 2^32)
``code_phase``    floor(r·K / 2^32), with r = (−E) mod 2^32
``code_step``     K
``carrier_step``  F
``carrier_phase`` 0
``spacing``       ``i_cfg.spacing`` of the request
``profile``       ``i_cfg.profile`` of the request
================= =====================================================================

An epoch exactly at E0 gives ``start_index`` = E0 and ``code_phase`` = 0.

The command is ready at most 210 cycles after the request. It is sent in the first cycle after that
in which the channel's ``i_cmd_busy`` bit is low and no ``CMD_IDLE`` from a weak handover takes the
port. If in that cycle the channel has gone idle in between (state no longer starting, or
``i_went_idle`` high), no command is sent. If the channel's mode is no longer idle, because
firmware started it, no command is sent and the outcome is ``CANCELLED``. The run tag of the new run
is ``i_ch_status.tag + 1`` as it reads in the cycle the command is sent, and the channel state
becomes acquire.

A start that reaches the channel after its start sample is a late start. ``i_late_start`` for a
channel in the acquire state ends the handover with outcome ``LATE`` and pulses ``o_failed``. With
H of 64 or more this happens only when the command slot was held busy.

Prompt sums
-----------

``mrl_ffe`` scans ``i_mbox_acquire`` round-robin, starting at the channel after the one it served
last (channel 0 after reset). It drives ``o_mbox_sel`` for one cycle, then captures ``i_mbox`` and
pulses ``o_mbox_pop`` in the next cycle. A channel whose pending bit has fallen in between is
skipped without a pop. Every acquire-mode dump is popped. It is discarded unless the channel is in
the acquire state, the dump's tag equals the run's tag and the dump's mode is acquire.

Sums k = 0 to 4 of a run are the first five dumps that are not discarded. For each:

* ``abs(ip)`` and ``abs(qp)`` are clipped to 2^25 − 1 (a 1 ms sum never reaches this), giving
  u and v, and the power is w_k = u^2 + v^2.
* The phase a_k, in units of 2^-20 cycle, is the ``mrl_cordic`` angle Z of (x0, y0) = (ip, qp)
  when ip ≥ 0, and of (−ip, −qp) plus 2^19 when ip < 0, taken modulo 2^20. The CORDIC is the one
  defined in the tracking loop arithmetic section, with x0 and y0 sign-extended to 36 bits.

From the fifth sum, with d_k = (a_{k+1} − a_k) mod 2^20 read as a signed 20-bit value (k = 0 to 3):

* s0 ≤ s1 ≤ s2 ≤ s3 are the four d_k sorted, and the median is m = floor((s1 + s2) / 2).
* Each difference more than a quarter cycle from the median is moved by half a cycle toward it:
  c_k = d_k − 2^19 when d_k − m > 2^18, c_k = d_k + 2^19 when d_k − m < −2^18, and c_k = d_k
  otherwise. This removes the phase step of a data-bit edge, of which five sums hold at most one.
* ``W = 2·c0 + 3·c1 + 3·c2 + 2·c3`` is ten times the least-squares slope through the five phases.
* The correction is ``C = floor((W * 419840 + 2^23) / 2^24)`` carrier NCO units, which is
  W/10 · 2^-20 cycle per 16,368 samples, rounded.
* The refined carrier step is ``F' = F + C``, clipped to the signed 32-bit range, and the refined
  code step is ``K' = 2^28 + floor(F' * 43577 / 2^26)``.

The estimate follows a residual of up to about 250 Hz (a quarter cycle per ms). Without noise,
acquisition phase 2 leaves at most half its offset d, which is 0.1 of the cell spacing D (50 Hz at
T = 1 ms). Noise adds to this bound and can let a neighbouring cell win, most often with T = 1 ms and
N = 1, so the residual can then exceed 100 Hz.

Switch to track or failure
--------------------------

The fifth sum is judged against the threshold T = ``i_cfg.power_threshold`` in the cycle of its
commit. When ``w_0 + ... + w_4 < 5 * T * 2^16`` the handover fails: ``o_cmd`` carries ``CMD_IDLE``
for the channel with ``tag_valid`` set and ``tag`` equal to the dumps' tag, the outcome is ``WEAK``
and ``o_failed`` pulses one cycle later. The other fields of that idle command carry those of the
command held in the start engine. They have no meaning, because ``mrl_corr`` applies a ``CMD_IDLE``
from its operation, channel and tag alone. The tag lets ``mrl_corr`` drop the idle when firmware has
restarted the channel in the meantime, which can happen when the commit falls in the strobe cycle
that applies a firmware ``CMD_IDLE``. The reset value of T and its derivation are given with
``HO_POWER_THRESHOLD`` in the handover register section. Otherwise ``o_upd`` carries this update,
``o_init`` carries the same channel, tag and steps in the same cycle, the outcome is ``DONE`` and
``o_done`` pulses one cycle later:

================= ===============================================================
Field             Value
================= ===============================================================
``kind``          ``UPD_TRACK``
``channel``       the run's channel
``tag``           the dumps' tag
``apply_index``   ``sample_index`` of the fifth sum + 1,024
``code_step``     K'
``carrier_step``  F'
``ms_offset``     0
================= ===============================================================

In both cases the channel state returns to idle. The update is sent at most 2,000 cycles (400
samples) after the fifth sum's dump, even when all 16 channels deliver their fifth sum at once, so
it always precedes its apply sample.

Run tags and idle
-----------------

Each dump's results are written in one commit cycle at the end of its service. In that cycle the
dump's tag is compared with the run's tag and with ``i_ch_status[ch].tag``. The commit is dropped,
and nothing is written or sent, when the channel is not in the acquire state, either tag differs, or
``i_went_idle`` or ``i_late_start`` of the channel is high. A dump in service when its channel goes
idle therefore cannot reach the next run.

``i_went_idle`` clears the channel's handover. When the channel was starting or in acquire, its
outcome becomes ``CANCELLED``, with no interrupt. A handover that ended before (done, weak or late)
keeps its outcome.

Channel status
--------------

``o_ch_status[ch]`` holds the state (``FFE_IDLE``, ``FFE_STARTING`` or ``FFE_ACQUIRE``), the outcome
of the last handover (``ffe_outcome_e``) and its PRN minus one. Their register encoding is given in
the handover register section.
