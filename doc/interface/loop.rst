Tracking loop arithmetic
========================

``mrl_loop`` closes the carrier and code loops of every channel in track mode. It serves the dumps
that ``mrl_corr`` leaves in the track mailboxes, one at a time, and answers each with a rate update
that ``mrl_corr`` applies 1,024 samples after the dump's last sample. This section defines every
operation of the engine bit-exactly, so that you can build a reference model from it. All numbers
are integers. ``>>>`` is an arithmetic right shift (floor division by a power of two), ``|x|`` is
the absolute value, and ``sgn(x)`` is -1 for a negative x and +1 otherwise (including 0).

Ports
-----

=================== ===== ======================================================================
Port                Dir   Description
=================== ===== ======================================================================
``i_cfg``           in    committed profiles and lock, bit-sync and FIFO settings
``i_mbox_track``    in    pending track dumps, one bit per channel
``o_mbox_sel``      out   channel whose mailbox is read
``i_mbox``          in    mailbox entry of ``o_mbox_sel``
``o_mbox_pop``      out   one-cycle pulse that clears the mailbox of ``o_mbox_sel``
``i_ch_status``     in    channel state from ``mrl_corr``, of which the run tag is used
``i_went_idle``     in    per-channel pulse, clears the channel's loop state
``o_upd_valid``     out   one-cycle pulse with ``o_upd``
``o_upd``           out   scheduled update (``UPD_RATES``, or ``UPD_ALIGN`` one cycle later)
``i_init_valid``    in    one-cycle pulse with ``i_init``
``i_init``          in    starting rates of a run (channel, tag, carrier and code step)
``o_code_lock``     out   C/N0 lock flag per channel
``o_carrier_lock``  out   phase lock flag per channel
``o_lock_lost``     out   per-channel pulse when a lock flag falls
``i_stat_req``      in    status read request (valid, channel, item), type ``loop_stat_req_t``
``o_stat``          out   32-bit status register value, valid from the cycle after the request
``i_bit_pop``       in    removes the oldest data bit
``i_bit_flush``     in    empties the data-bit FIFO
``o_bit_valid``     out   the FIFO is not empty
``o_bit``           out   oldest data bit (channel, sign, end sample index)
``o_bit_level``     out   entries in the FIFO, 0 to 32
``o_bit_overflow``  out   pulse when a data bit is dropped
=================== ===== ======================================================================

Service order
-------------

The engine scans ``i_mbox_track`` round-robin, starting at the channel after the one it served
last (channel 0 after reset). It drives ``o_mbox_sel`` for one cycle, then captures ``i_mbox`` and
pulses ``o_mbox_pop`` in the next cycle. A channel whose pending bit has fallen in between is
skipped without a pop. Each dump is finished within 256 cycles of its pop, and an assertion
checks this bound. No dump overtakes another of the same channel.

Every write that results from a dump is decided in one commit cycle, the last cycle of its
arithmetic. In that cycle the dump's tag is compared with ``i_ch_status[ch].tag``. On a mismatch, or
when ``i_went_idle[ch]`` is high in that cycle, nothing is written or sent, so a dump that was in
service when its channel went idle cannot leak into the next run. Otherwise the channel's loop
state, lock flags and status and the data-bit push take effect at the clock edge that ends the
commit cycle, and ``o_upd_valid``, ``o_upd`` and ``o_lock_lost`` are registered outputs asserted in
the cycle after it. A testbench therefore sees the update together with the new flags, status and
FIFO entry, and an ``i_went_idle`` pulse in that same cycle comes after the commit. The state is
then cleared by the pulse, and ``mrl_corr`` drops the update by its stale tag. In the rest of this
section, "the dump" means a dump that passes this check. After the commit the engine writes the state
back, one word a cycle for 14 cycles plus one cycle for each status read in between, and starts no
other dump until it has finished. The 256-cycle bound covers this write-back.

Definitions used below:

* ``L`` is ``dump.length_ms`` and ``prof`` is ``i_cfg.profile[dump.profile]``.
* ``IE, QE, IP, QP, IL, QL`` are the dump's six signed 32-bit sums.
* ``sat64(x)`` clamps x to the signed 64-bit range, ``sat32(x)`` to the signed 32-bit range and
  ``satu32(x)`` to 0 .. 2^32-1.

Channel state
-------------

=================== ====== ================================================================
State               Width  Use
=================== ====== ================================================================
started             1      a dump of this run has been served
last_profile        2      profile of the last dump
last_length         5      length_ms of the last dump
prev_valid          1      prev_i and prev_q belong to the dump before
prev_i, prev_q      32+32  prompt of the last dump (signed)
w1                  64     carrier frequency integrator, carrier NCO units times 2^32
w2                  64     carrier rate integrator, carrier NCO units times 2^32 per ms
v                   64     code integrator, code NCO units times 2^32
init_pending        1      starting rates waiting for the first dump
init_tag            12     tag of the starting rates
init_carrier        32     starting carrier step (signed)
init_code           32     starting code step
lock_count          8      dumps in the phase lock window
lock_acc            25     sum of phase lock ratios in the window (signed)
cn0_count           8      pairs in the C/N0 window
cn0_acc             25     sum of power ratios in the window
carrier_lock        1      phase lock flag
code_lock           1      C/N0 lock flag
hist[0..19]         20x8   sign changes seen at each ms of the bit
lead_bin            5      bin with the largest count
lead_count          8      largest count
second_count        8      largest count among the other bins
align_sent          1      the alignment has been sent
bit_open            1      a data bit is being summed
bit_acc             32     prompt I sum of the open bit (wraps)
bit_ms              5      ms summed into the open bit
=================== ====== ================================================================

Reset and ``i_went_idle[ch]`` set every field of the channel to zero, together with its status
fields. When ``i_went_idle[ch]`` and the commit cycle of a dump of ch coincide, the clear wins.
The state is kept in an SRAM without a reset value. Only ``started`` and the two lock flags are in
flops, and a channel with ``started`` equal to 0 reads every stored field as zero.

Starting rates
--------------

``i_init_valid`` stores ``i_init`` in the channel's init fields and sets ``init_pending``, which
replaces any pending init. When the engine captures a dump with ``init_pending`` set and
``init_tag`` equal to the dump's tag, the init is used in that service and ``init_pending`` is
cleared. An init with another tag stays pending and is never used by that run. An init arriving
in the capture cycle or later is left for the next dump. ``i_went_idle`` clears ``init_pending``
(an init in the same cycle is lost).

Using the init means, before any other step:

* ``w1 = init_carrier * 2^32``
* ``w2 = 0``
* ``v = sat64((init_code - 2^28 - AID(init_carrier)) * 2^32)``

``AID(c) = (c * 43577) >>> 26`` for a signed 32-bit c. This is the carrier aiding, 1/1540 to
within 4 ppm, because one carrier NCO unit (16.368 MHz / 2^32) and one code NCO unit
(1.023 Mchip/s / 2^28) are the same 3.81 mHz.

Restart on a profile or length change
-------------------------------------

If ``started`` is 1 and the dump's profile differs from ``last_profile`` or ``L`` differs from
``last_length``, then ``prev_valid``, ``lock_count``, ``lock_acc``, ``cn0_count`` and ``cn0_acc``
are set to zero before the steps below. The lock flags keep their values.

CORDIC
------

``mrl_cordic`` runs 16 vectoring iterations on signed 36-bit x and y and a signed 24-bit angle z
in units of 2^-20 cycle. It starts with x = x0 (x0 >= 0), y = y0 and z = 0. Iteration i
(i = 0 to 15) does:

* if y >= 0: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``, ``z' = z + A[i]``
* otherwise: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - A[i]``

``A[i] = round(atan(2^-i) * 2^20 / (2 pi))``:

== ======= == ===== == ==== == ===
i  A[i]    i  A[i]  i  A[i] i  A[i]
== ======= == ===== == ==== == ===
0  131072  4  10417 8  652  12 41
1  77376   5  5213  9  326  13 20
2  40884   6  2607  10 163  14 10
3  20753   7  1304  11 81   15 5
== ======= == ===== == ==== == ===

The outputs are the magnitude ``M = x`` and the angle ``Z = z`` after iteration 15. The CORDIC
gain (about 1.6468) is not removed, because every magnitude enters only a ratio of two magnitudes
made with the same gain. For a sum pair (I, Q) the engine uses ``x0 = |I|`` and ``y0 = sgn(I) * Q``.

Divider
-------

``DIV(a, b)`` takes unsigned 36-bit a and b with ``a <= 2b`` and returns the 17-bit
``floor(a * 2^15 / b)``, so 2^15 stands for 1. ``DIV(a, 0) = 0``. ``mrl_divider`` computes it in 17
restoring steps without a divide operator. Every ratio below is a Q15 value made by ``DIV``, with
the sign applied to the quotient (truncation toward zero).

Discriminators
--------------

Costas phase error. The CORDIC on (IP, QP) gives ``MP`` and ``ZP``. The phase error in units of
2^-16 cycle is ``ep = (ZP + 8) >>> 4``.

Delay lock. The CORDIC on (IE, QE) and on (IL, QL) gives ``ME`` and ``ML``. With
``n = ME - ML`` and ``d = ME + ML``, ``D = sgn(n) * DIV(|n|, d)``. The code error in units of 2^-15
chip is ``ec = (D * S) >>> 15``, where S depends on the dump's spacing:

=============== ===== ===================================
Spacing         S     Early-to-late spacing (chip)
=============== ===== ===================================
SPACING_HALF    24576 0.5
SPACING_QUARTER 28672 0.25
SPACING_TENTH   31130 0.1 (also used for the value 3)
=============== ===== ===================================

A positive ec means the signal is ahead of the prompt replica, and it raises the code step.

Normalization. The shift s is the smallest value from 0 to 16 for which each of IP, QP, pi and pq,
shifted right by s, lies in -2^15 .. 2^15-1. Here ``pi = prev_i`` and ``pq = prev_q`` when
``prev_valid`` is 1, and both are 0 otherwise. Then ``i1 = pi >>> s``, ``q1 = pq >>> s``,
``i2 = IP >>> s`` and ``q2 = QP >>> s``, and ``p = i2*i2 + q2*q2``.

Frequency lock. When ``prev_valid`` is 1:

* ``cross = i1*q2 - q1*i2`` and ``dot = i1*i2 + q1*q2``
* ``c = cross`` if ``dot >= 0``, else ``c = -cross``, then c is clamped to ``-p .. p``
* ``f = sgn(c) * DIV(|c|, p)``
* ``ef = (f * R[L]) >>> 16`` with ``R[L] = round(65536 / L)`` for L = 1 to 31 and ``R[0] = 0``

When ``prev_valid`` is 0, ``ef = 0``. The values of R for L = 1, 2, 4, 5, 10 and 20 are 65536,
32768, 16384, 13107, 6554 and 3277.

Phase lock ratio. ``r = sgn(i2*i2 - q2*q2) * DIV(|i2*i2 - q2*q2|, p)``.

Power ratio. When ``prev_valid`` is 1, with ``a1 = |i1|``, ``b1 = sgn(i1) * q1``, ``a2 = |i2|`` and
``b2 = sgn(i2) * q2``:

* ``nbp = (a1 + a2)^2 + (b1 + b2)^2``
* ``wbp = i1*i1 + q1*q1 + i2*i2 + q2*q2``
* ``mu = DIV(nbp, wbp)``, from 0 to 2^16

The sign of I wipes the data bit from each sum, so a bit edge between the two dumps does not lower
``mu``. For a pair of dumps, ``C/N0 = (mu' - 1) / ((2 - mu') * T)`` with ``mu' = mu / 2^15`` and T
the dump length in seconds.

Lock detectors
--------------

Let ``WL = i_cfg.lock_window`` and ``WC = i_cfg.cn0_window``, each replaced by 1 when it is 0.

Each detector has a declare threshold and a lose threshold. A flag that is 0 is judged against the
declare threshold, and a flag that is 1 against the lose threshold:

================ ====================== ========================== =====================
Flag             Sum                    Declare threshold          Lose threshold
================ ====================== ========================== =====================
``carrier_lock`` ``lock_acc`` (signed)  ``i_cfg.lock_threshold``   ``i_cfg.lock_lose``
``code_lock``    ``cn0_acc`` (unsigned) ``i_cfg.cn0_threshold``    ``i_cfg.cn0_lose``
================ ====================== ========================== =====================

Every dump adds r to ``lock_acc`` and 1 to ``lock_count``. When ``lock_count`` reaches WL, the new
``carrier_lock`` is ``lock_acc >= T * WL`` (signed), where T is ``i_cfg.lock_lose`` if
``carrier_lock`` is 1 and ``i_cfg.lock_threshold`` otherwise. The status ``lock_sum`` takes
``lock_acc``, and ``lock_acc`` and ``lock_count`` return to 0. A lose threshold below the declare
threshold gives the flag hysteresis, so a signal whose window sums stay between the two thresholds
changes the flag at most once. With equal thresholds the flag follows every window.

The window closes only on the dump at which ``lock_count`` becomes equal to WL. If WL is lowered to
the current ``lock_count`` or below during a window, the count runs on to 255, wraps to 0 and closes
the window when it reaches the new WL. That window spans 256 + WL dumps in all, and its sum is still
compared with ``i_cfg.lock_threshold * WL``. ``cn0_count`` behaves in the same way when WC is lowered,
counting dump pairs. Neither sum can overflow its 25 bits in such a window. A change of profile index
or dump length restarts both windows, so a profile change after the write avoids the long window.

A dump with ``prev_valid`` equal to 1 adds mu to ``cn0_acc`` and 1 to ``cn0_count``. When
``cn0_count`` reaches WC, the new ``code_lock`` is ``cn0_acc >= T * WC`` (unsigned), where T is
``i_cfg.cn0_lose`` if ``code_lock`` is 1 and ``i_cfg.cn0_threshold`` otherwise. The status
``cn0_sum`` takes ``cn0_acc``, and ``cn0_acc`` and ``cn0_count`` return to 0.

``o_lock_lost[ch]`` pulses with the update when either flag changes from 1 to 0. The channel
stays in track, and only firmware takes it out. Both flags start at 0 in a new run.

Loop filters
------------

The filters run at every dump. A gain g from the profile is ``g.mant * 2^-g.shift`` (16-bit
unsigned mantissa, shift 0 to 31). For a gain g and an error e:

* ``t(g, e) = g.mant * e``
* ``prop(g, e) = t(g, e) >>> g.shift``
* ``inc(g, e) = t(g, e) * L * 2^(32 - g.shift)``, exact

The proportional terms act on the rates directly, and every integrator step is scaled by the dump
length L in ms. A profile's gains are therefore gains per ms, and a 1 ms dump before bit sync is
filtered with the same profile as a 20 ms dump after it.

A term is included when its order field enables it. A term that is not included is 0.

============ ==================== ============================
Term         Included when        Value
============ ==================== ============================
kp0          always               ``prop(pll_c0, ep)``
kp1          ``pll_order >= 2``   ``inc(pll_c1, ep)``
kp2          ``pll_order == 3``   ``inc(pll_c2, ep)``
kf1          ``fll_order >= 1``   ``inc(fll_c1, ef)``
kf2          ``fll_order == 2``   ``inc(fll_c2, ef)``
kd0          always               ``prop(dll_c0, ec)``
kd1          ``dll_order == 2``   ``inc(dll_c1, ec)``
============ ==================== ============================

The state is updated in this order, each sum taken exactly before it is clamped:

1. ``w2 = sat64(w2 + kp2 + kf2)`` if ``pll_order == 3`` or ``fll_order == 2``, otherwise ``w2 = 0``
2. ``w1 = sat64(w1 + kp1 + kf1 + L * w2)``, with the new w2
3. ``carrier = sat32((w1 >>> 32) + kp0)``
4. ``v = sat64(v + kd1)``
5. ``code = satu32(2^28 + AID(carrier) + (v >>> 32) + kd0)``

With ``dll_order == 1``, v keeps the value given by the starting rates.

Bit sync
--------

Bit sync runs on dumps with ``dump.bit_synced == 0``, ``L == 1``, ``prev_valid == 1`` and
``align_sent == 0``. If the sign bit of IP differs from the sign bit of ``prev_i``, the bin
``k = dump.ms_in_bit`` is counted. A bin saturates at 255, and a saturated bin is not counted
again. When bin k goes from c to c + 1:

* if ``k == lead_bin``: ``lead_count = c + 1``
* else if ``c + 1 > lead_count``: ``second_count = lead_count``, ``lead_bin = k``,
  ``lead_count = c + 1``
* else: ``second_count = max(second_count, c + 1)``

After a counted change, the engine aligns the channel when ``lead_count >= bitsync_threshold`` and
``lead_count - second_count >= bitsync_margin``. It then sends ``UPD_ALIGN`` with
``ms_offset = lead_bin`` in the cycle after the dump's ``UPD_RATES``, and sets ``align_sent``. The
channel's ``mrl_corr`` counter then makes the ms with the winning index the first ms of a bit.

Data bits
---------

Data bits are summed from dumps with ``dump.bit_synced == 1``:

* if ``dump.ms_in_bit == 0``: ``bit_open = 1``, ``bit_acc = IP``, ``bit_ms = L``
* else if ``bit_open == 1``: ``bit_acc = bit_acc + IP``, ``bit_ms = bit_ms + L``

If then ``bit_open == 1`` and ``dump.ms_in_bit + L == 20``, the bit ends. When ``bit_ms == 20`` the
engine pushes ``{channel, bit_acc[31], dump.sample_index}`` into the data-bit FIFO, and in every
case ``bit_open`` returns to 0. The first bit after alignment is usually partial and is not
pushed. Bits of different channels enter the FIFO in service order, so a model should compare the
bits of each channel in their own order.

The FIFO holds 32 entries. ``o_bit_valid`` and ``o_bit`` show the oldest entry, and ``i_bit_pop``
removes it at the clock edge (a pop of an empty FIFO does nothing). A push that finds 32 entries,
counted before a pop in the same cycle, is dropped and pulses ``o_bit_overflow``. ``i_bit_flush``
empties the FIFO, and a push in the same cycle is stored after the flush. ``o_bit_level`` is the
entry count.

Updates
-------

Every dump sends an ``UPD_RATES`` update with ``channel`` the dump's channel, ``tag = dump.tag``,
``apply_index = dump.sample_index + 1024``, ``carrier_step = carrier``, ``code_step = code`` and
``ms_offset = 0``. The dump that decides bit sync also sends an ``UPD_ALIGN`` update in the next
cycle, with the same fields except ``ms_offset = lead_bin``. ``mrl_corr`` keeps rates and alignment
in separate slots, so the alignment does not replace the rate update.

End of service
--------------

The commit also sets ``prev_i = IP``, ``prev_q = QP``, ``prev_valid = 1``,
``last_profile = dump.profile``, ``last_length = L`` and ``started = 1``.

Status
------

A status read is a one-cycle request on ``i_stat_req`` with the channel and the item. ``o_stat``
carries the answer from the next cycle on and holds it until the cycle after the next request, so
the latency is exactly one cycle. The item numbers follow the channel status registers:

==== ======================= ===============================================================
Item Name                    Value
==== ======================= ===============================================================
0    ``STAT_FLAGS``          ``carrier_lock`` (bit 0), ``code_lock`` (bit 1), ``align_sent``
                             (bit 2), ``lead_bin`` (bits 12:8)
1    ``STAT_LOCK_SUM``       ``lock_acc`` of the last complete phase lock window, sign-extended
2    ``STAT_CN0_SUM``        ``cn0_acc`` of the last complete C/N0 window
3    ``STAT_PROMPT_I``       IP of the last dump
4    ``STAT_PROMPT_Q``       QP of the last dump
5    ``STAT_CARRIER_STEP``   ``carrier`` of the last dump
6    ``STAT_CODE_STEP``      ``code`` of the last dump
7    ``STAT_RESERVED``       0
==== ======================= ===============================================================

The answer to a request made in cycle t shows the channel as it stands in cycle t. A dump whose
update is on ``o_upd_valid`` in cycle t or earlier is included, and a dump whose commit cycle is t
or later is not. This holds while the engine loads or writes back the same channel, because a
request during the write-back takes the word from the engine. An ``i_went_idle`` pulse in cycle t
is not seen by that request, and every later request of the channel returns 0 until its next
commit.

Status reads share the state RAM with the engine and take precedence, so each request except one
for item 7 delays the engine's RAM access by one cycle. The register block makes at most one request
per APB transfer, which is one in two cycles, and the service then stays within its 256 cycles.
