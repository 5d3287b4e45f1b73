Correlator
==========

``mrl_corr`` despreads the baseband sample stream for 16 channels. Each channel has its own code
and carrier NCO, a G1/G2 code generator, early, prompt and late replicas and six accumulators. Every
running channel processes every sample exactly once, and a channel changes its configuration only
at a sample boundary in its own slot. This section gives the behaviour at the ports bit-exactly, so
that you can build a model that predicts every dump and every latched record.

Parameters and ports
--------------------

================== ======= ==========================================================================
Parameter          Default Description
================== ======= ==========================================================================
``NUM_CHANNELS_P`` 16      Number of channels, a multiple of ``NUM_LANES_P``
``NUM_LANES_P``    4       Number of lanes. Each lane serves at most 4 channels (slots).
================== ======= ==========================================================================

======================== ===== ================================================================
Port                     Dir   Description
======================== ===== ================================================================
``i_bb_valid``           in    Baseband sample strobe, at least 5 cycles apart
``i_bb``                 in    Baseband sample (4-bit I and Q, two's complement)
``i_bb_index``           in    Sample index of ``i_bb``, valid with ``i_bb_valid``
``i_epoch``              in    With ``i_bb_valid``, latch every channel after this sample
``i_cmd_valid``          in    Firmware command in ``i_cmd``
``i_ffe_cmd_valid``      in    Handover command in ``i_ffe_cmd``
``o_cmd_busy``           out   Per channel, the command slot is occupied
``i_loop_upd_valid``     in    Scheduled update from the loop engine in ``i_loop_upd``
``i_ffe_upd_valid``      in    Scheduled update from the handover unit in ``i_ffe_upd``
``o_mbox_track``         out   Per channel, a pending dump made in track mode
``o_mbox_acquire``       out   Per channel, a pending dump made in acquire mode
``i_loop_mbox_sel``      in    Channel shown on ``o_loop_mbox`` (combinational read)
``i_loop_mbox_pop``      in    Clear the pending flag of ``i_loop_mbox_sel``
``i_ffe_mbox_sel``       in    Channel shown on ``o_ffe_mbox`` (combinational read)
``i_ffe_mbox_pop``       in    Clear the pending flag of ``i_ffe_mbox_sel``
``o_ch_status``          out   Per channel: mode, run tag, bit sync, active profile and spacing
``o_late_start``         out   Per channel, pulse when a start came too late
``o_went_idle``          out   Per channel, pulse when ``CMD_IDLE`` was applied
``i_profile_dump_ms``    in    Dump length K of each of the four loop profiles
``i_code_lock``          in    Per channel code lock flag, copied into latched records
``i_carrier_lock``       in    Per channel carrier lock flag, copied into latched records
``o_latch_done``         out   Pulse when every channel of an epoch record is latched
``o_latch_busy``         out   The latch bank holds a record that is not yet released
``i_latch_release``      in    The record has been copied, free the bank
``i_latch_rd_channel``   in    Channel shown on ``o_latch_rd_data`` (combinational read)
======================== ===== ================================================================

Frame timing
------------

Every ``i_bb_valid`` starts a frame. The cycle of the strobe is the command slot. Channel ch sits in
lane ch mod ``NUM_LANES_P`` and slot s = ch / ``NUM_LANES_P``, and it processes the sample in the
cycle s + 1 after the strobe. The strobe must come at least 5 cycles after the previous one (an
assertion checks this). With strobe cycle t, the ports respond as follows.

============================================== =====================================================
Event                                          First cycle in which it is visible
============================================== =====================================================
``o_went_idle``, ``o_late_start`` pulse        t + 1
``o_ch_status`` after commands and starts      t + 1
``o_ch_status`` after the channel's sample     t + s + 2
Pending dump of sample t on ``o_mbox_*``       t + s + 6
``o_latch_busy`` after an epoch                t + 1
``o_latch_done`` pulse                         t + S + 1 (S slots per lane)
============================================== =====================================================

Channel state
-------------

Each channel holds the following state. All of it is reset to zero (mode ``MODE_IDLE``, tag 0).

================== ======= ======================================================================
Field              Width   Meaning
================== ======= ======================================================================
mode               2       ``MODE_IDLE``, ``MODE_ACQUIRE`` or ``MODE_TRACK``
tag                12      Run tag, wraps
armed, running     1 + 1   Started and waiting for the start index, or processing samples
c                  10      Chip index, 0 to 1022
f                  32      Code NCO fraction of a chip
code step          32      Added to f every sample
P                  64      Carrier phase, signed, cycles times 2^32 plus fraction
carrier step       32      Signed, sign-extended and added to P every sample
ms_in_bit          5       0 to 19
bit_count          32      Wraps
bit_synced         1       Set by ``UPD_ALIGN``
spacing            2       Active spacing, with a pending value and flag
profile            2       Active loop profile, with a pending value and flag
IE, QE, IP, QP,    32 each Signed accumulators, wrapping
IL, QL
================== ======= ======================================================================

The code value of chip k is +1 for a chip bit of 0 and -1 for a chip bit of 1. The chip bits are
the C/A code produced by G1 = 1 + x^3 + x^10 loaded with all ones and G2 = 1 + x^2 + x^3 + x^6 +
x^8 + x^9 + x^10 loaded with the channel's seed, at chip 0. Seed bit k is stage k + 1, and the chip
bit is the XOR of both stage 10 outputs. The seeds of PRN 1 to 32 are ``mrl_pkg::g2_seed``, and the
codes they give equal the G2 phase-selector codes of the GPS interface specification (Table 3-Ia).

Sample processing
-----------------

A running channel processes sample n in these steps. All fraction arithmetic is modulo 2^32, and
chip indices are modulo 1023.

1. Scheduled rates. If the rate slot holds an update with apply index n, the code and carrier steps
   take its values before anything else, and ``UPD_TRACK`` also sets the mode to ``MODE_TRACK``.
2. Carrier wipe with the phase before the advance. With k = P[31:29], c = ``lo_cos(k)`` and
   s = ``lo_sin(k)``, the wiped sample is wi = bi·c + bq·s and wq = bq·c − bi·s (range −21 to 21).
3. Replicas. With h = ``half_spacing(spacing)``, the offsets are o_E = h − 2^27, o_P = −2^27 and
   o_L = −h − 2^27 fraction units. For each replica the position a = (c, f) + o is formed with the
   carry or borrow into the chip index. If a.f + code step ≥ 2^32, a chip boundary lies inside the
   sample step, and with r = a.f + code step − 2^32 and w = min(64, r >> 22) the replica is
   code[a.c]·(64 − w) + code[a.c + 1]·w. Otherwise it is 64·code[a.c]. Replicas lie in −64 to 64.
4. Accumulate. IE += wi·E, QE += wq·E, and likewise for P and L.
5. Advance. f + code step gives the new f and a carry. On a carry c = c + 1, wrapping 1022 to 0.
   P increases by the sign-extended carrier step.
6. Millisecond boundary. A wrap of c to 0 is a ms boundary, and the rest of this list applies only
   there. ms_in_bit counts up modulo 20, and bit_count increments when ms_in_bit wraps to 0.
7. Alignment. If the align slot is valid and n is at or past its apply index, ms_in_bit becomes
   (ms_in_bit − (ms_offset mod 20)) mod 20, bit_synced is set and the slot is emptied. bit_count
   is not changed by the alignment.
8. Dump decision. The boundary ends a dump if the channel was not bit synced before this boundary,
   or an alignment was applied here, or the new ms_in_bit is a multiple of K. K is
   ``i_profile_dump_ms`` of the active profile. A K other than 2, 4, 5, 10 or 20 acts as 1.
9. Profile. A pending profile becomes active when the channel is bit synced and the new ms_in_bit
   is 0. The dump decision above still uses the old profile.
10. Dump. The six sums (including sample n) go to the mailbox with the fields below. The
    accumulators restart from zero with the next sample, and a pending spacing becomes active from
    the next sample.

Note that the code step enters step 3 as well as step 5, so a rate update also changes the boundary
weights of its own sample. The weights resolve the code phase to 2^22 fraction units (1/1024 chip),
so the sums follow the code phase even at exactly 16 samples per chip, where point-sampled replicas
stay flat over 1/16 chip.

Dump fields
-----------

================ ===========================================================================
Field            Value
================ ===========================================================================
``tag``          Run tag of the channel
``mode``         Mode during sample n (after a ``UPD_TRACK`` at n)
``profile``      Active profile before the boundary
``length_ms``    Number of ms boundaries since the previous dump or the start, this one included
``spacing``      Spacing the sums were made with
``bit_synced``   bit_synced before the boundary
``ms_in_bit``    ms_in_bit at the start of the dump (0 after a start)
``bit_count``    bit_count at the start of the dump (0 after a start)
``sample_index`` n
``ie`` to ``ql`` The six accumulators
================ ===========================================================================

After bit sync every dump ends on a multiple of K and the bit edge (ms_in_bit 0) always ends a dump,
so no dump straddles a bit edge.

Commands
--------

A command is taken from ``i_cmd`` or ``i_ffe_cmd`` when its ``op`` is not ``CMD_NONE``, its channel
exists and it is current. A command with ``tag_valid`` low is always current. A command with
``tag_valid`` high is current only when its ``tag`` equals the channel's tag, and in a strobe cycle
the tag that counts is the one after the slot has been applied. A command that is not current is
ignored as if it had not been sent, so it neither fills nor replaces the slot and it does not win
over a command from the other source. The handover unit tags its ``CMD_IDLE`` with the run it ends,
so an idle that arrives after firmware has restarted the channel cannot stop the new run. Firmware
commands carry ``tag_valid`` low. A current command waits in the channel's command slot and applies
at the first sample whose ``i_bb_valid`` comes in a later cycle. Before that sample is processed,
the slot is applied and then an armed channel whose start index equals the sample index starts.

======================= =============================================================================
Op                      Effect when applied at sample m
======================= =============================================================================
``CMD_IDLE``            Mode ``MODE_IDLE``, tag + 1, rate and align slots and mailbox cleared,
                        ``o_went_idle`` pulse. Applies in any mode.
``CMD_START``           Only for an idle channel and a mode of ``MODE_ACQUIRE`` or ``MODE_TRACK``.
                        Tag + 1, the given mode, seed, code phase, steps, carrier fraction (cycles 0),
                        spacing and profile are loaded, c = 0, ms_in_bit = 0, bit_count = 0,
                        bit_synced = 0. If start_index < m the start is late, the channel is idle
                        again with tag + 2 in total and ``o_late_start`` pulses. Otherwise the
                        channel runs from sample start_index, which is its first sample, with zero
                        accumulators.
``CMD_RATES``           Code and carrier steps replaced from sample m on
``CMD_PROFILE``         If bit synced, the profile is pending until the next bit edge. Otherwise it is
                        active from sample m.
``CMD_SPACING``         Pending until the next dump boundary at or after sample m
======================= =============================================================================

``CMD_RATES``, ``CMD_PROFILE`` and ``CMD_SPACING`` have no effect on an idle channel, and
``CMD_START`` has none on an armed or running one. A channel that is armed but not yet running
reports its new mode and tag on ``o_ch_status``.

A command may be sent to a channel only while ``o_cmd_busy`` of that channel is low. The one
exception is ``CMD_IDLE``, which replaces whatever waits in the slot. When both sources address the
same channel in one cycle with current commands, a ``CMD_IDLE`` from either wins, and otherwise the
firmware command is taken. In the strobe cycle the slot is emptied and refilled in the same edge, so a command sent in
that cycle is taken even though ``o_cmd_busy`` still shows the old slot.

Scheduled updates
-----------------

An update is checked in the cycle it arrives. It is dropped if the channel is not running or if its
tag differs from the channel's tag. ``UPD_RATES`` and ``UPD_TRACK`` go into the rate slot,
``UPD_ALIGN`` into the align slot, and a newer update replaces an older one of the same slot. If both
sources address one channel in the same cycle, only the handover unit's update is taken.

The apply index must be greater than the index of the last sample strobed before or in the arrival
cycle (an assertion checks this). ``UPD_RATES`` and ``UPD_TRACK`` apply at the start of sample
apply_index. ``UPD_ALIGN`` applies at the first ms boundary whose sample index is at or past
apply_index. The loop engine sends apply_index = dump sample_index + 1024.

Mailbox
-------

Each channel has one mailbox with a pending flag. ``o_mbox_track`` and ``o_mbox_acquire`` show the
pending flag split by the dump's mode. Both read ports show any channel, and a pop on either port
clears the flag. A dump into a pending mailbox is a design error. The dump is then discarded and an
assertion fires. A dump still in the lane pipeline when ``CMD_IDLE`` is applied is discarded by its
tag.

Epoch latch
-----------

When ``i_epoch`` comes with sample n and ``o_latch_busy`` is low, every channel writes its record in
its own slot after processing sample n. ``o_latch_busy`` rises in the next cycle and stays high
until ``i_latch_release``. A release before ``o_latch_done`` is ignored, and an epoch while
``o_latch_busy`` is high is not taken (both are caller errors and carry assertions).

================ ===========================================================================
Record field     Value for a running channel
================ ===========================================================================
mode, tag        After sample n
bit_synced       After sample n
code_lock        ``i_code_lock`` in the strobe cycle of sample n
carrier_lock     ``i_carrier_lock`` in the strobe cycle of sample n
ms_in_bit        After sample n
bit_count        After sample n
chip, code_phase c and f after sample n
carrier_cycles   P[63:32] after sample n
carrier_phase    P[31:0] after sample n
================ ===========================================================================

A channel that is idle, or armed and waiting for its start index, latches mode ``MODE_IDLE``, its
tag and zero in every other field.

Observation points
------------------

For each lane l, ``lane_visit_valid[l]``, ``lane_visit_channel[l]`` and ``lane_visit_index[l]`` in
``mrl_corr`` are high in the cycle in which lane l processes sample ``lane_visit_index[l]`` for a
running channel. Testbenches may read them by hierarchical name.
