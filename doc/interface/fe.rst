Front end
=========

``mrl_fe`` turns each accepted 2-bit sample into one complex baseband sample of 4+4 bits, which
goes to the channels, and on request resamples the baseband to 2.048 Msps and writes it into the
10 ms snapshot RAM that the acquisition engine reads. This section gives every rule you need to
predict the baseband samples, the snapshot contents and the snapshot handshake exactly. Cycles and
N(u) are used as defined in the clock and sample port sections.

Ports
-----

======================== ===== ===== ==============================================================
Port                     Dir   Width Description
======================== ===== ===== ==============================================================
``i_sample_valid``       in    1     sample strobe
``i_sample_i``           in    2     in-phase sample, sign-magnitude
``i_sample_q``           in    2     quadrature sample, complex format only
``i_cfg``                in    33    sample format and IF step (``mrl_pkg::fe_cfg_t``)
``o_sample_accept``      out   1     high in the cycle of an accepted strobe
``o_overrun``            out   1     high in the cycle of a dropped strobe
``o_bb_valid``           out   1     baseband strobe, 2 cycles after ``o_sample_accept``
``o_bb``                 out   8     baseband sample, I in bits 7:4 and Q in bits 3:0
``i_bb_index``           in    64    index of the sample at ``o_bb_valid``, from ``mrl_time``
``i_snap_capture``       in    1     capture request, one cycle
``i_snap_start_index``   in    64    first input sample of the capture
``i_snap_ms``            in    4     capture length L in ms, 1 to 10
``i_snap_cancel``        in    1     releases an armed capture, one cycle
``o_snap_refused``       out   1     one-cycle pulse, the request was refused
``o_snap_busy``          out   1     a capture is armed or running
``o_snap_done``          out   1     one-cycle pulse with the write of the last word
``i_snap_read_lock``     in    1     level, the reader asks for the RAM
``o_snap_read_granted``  out   1     the reader owns the RAM
``i_snap_rd_en``         in    1     read enable, honoured only while granted
``i_snap_rd_addr``       in    12    word address, 0 to 2559
``o_snap_rd_data``       out   64    read word, two cycles after ``i_snap_rd_en``, from a register
======================== ===== ===== ==============================================================

The strobe spacing rule is the one given for the sample port. ``o_sample_accept`` or
``o_overrun`` is high in the cycle of every strobe, never both, and neither is high while
``i_rst_n`` is low. ``o_bb`` keeps its value between baseband strobes.

Decode
------

Each 2-bit value has its sign in bit 1 and its magnitude in bit 0.

===== =====
Raw   Value
===== =====
00    +1
01    +3
10    -1
11    -3
===== =====

In the real format (``FE_CONFIG.FORMAT`` = 0) the input is x = xi + j0, with xi decoded from
``i_sample_i``, and ``i_sample_q`` is ignored. In the complex format (``FORMAT`` = 1) the input is
x = xi + j·xq, with xq decoded from ``i_sample_q``.

IF mixing
---------

A 32-bit phase p is reset to 0. Sample n is mixed with the phase p(n), and then the phase advances,
p(n+1) = (p(n) + S(n)) mod 2^32. S(n) is the IF step (``FE_IF_STEP``) and the format of sample n is
``FORMAT``, both as they stand in the cycle in which sample n is accepted. A new step therefore
first shows in the phase of the sample after the first sample accepted with it.

The local oscillator index is k = p(n)[31:29], and c and s are read from this table
(``mrl_pkg::lo_cos`` and ``mrl_pkg::lo_sin``, which approximate 2.24·cos and 2.24·sin of
(k + 0.5)·45°).

=== === ===
k   c   s
=== === ===
0   2   1
1   1   2
2   -1  2
3   -2  1
4   -2  -1
5   -1  -2
6   1   -2
7   2   -1
=== === ===

The baseband sample is

* yi = sat(xi·c + xq·s),
* yq = sat(xq·c − xi·s),

where sat clips to the range −7 to +7. Only the complex format can exceed it (up to ±9). Both parts
are 4-bit two's complement and never take the value −8.

Resampler
---------

The resampler runs only during a capture. Let the capture start at sample S and last L ms. Its
input m (0 ≤ m < 16,368·L) is baseband sample S + m, and its output k (0 ≤ k < 2,048·L) sums the
inputs m for which ⌊128·m / 1023⌋ = k. Every output therefore sums 8 inputs, starting at
m = 8k − ⌊k/128⌋, except the outputs with k mod 128 = 127, which sum 7. Exactly 2,048 outputs come
from every 16,368 inputs, and the mean position of the inputs of an 8-input output is
S + 8k − ⌊k/128⌋ + 3.5.

The 7-input outputs are not scaled. Such an output carries 7/8 of the signal of a full output but
also 7/8 of its noise power, so in a correlation over the snapshot the unit weight is already the
matched weight, and every input enters the correlation exactly once. Scaling it by 8/7 would add
noise in the same proportion as signal and gain nothing. The specification budgets the cost of the
unscaled short outputs at 0.01 dB of correlation signal-to-noise ratio against the same outputs
scaled by 8/7, at every code delay. The check correlates a noise-free PRN 1 code at 512 random
delays through the resampler windows with the acquisition replica and takes the best lag:

============================================================ ============ ============
Quantity (``make test-fe``, ``fe.resampler_loss``)             Mean         Worst
============================================================ ============ ============
Loss against a matched filter at the input rate               1.546 dB     2.497 dB
Short outputs at unit weight against 8/7                      −0.0005 dB   0.0017 dB
Whole-input windows against fractional windows                0.085 dB     0.112 dB
============================================================ ============ ============

The first row is the cost of integrating 8 inputs and correlating at two samples per chip, which
any 2.048 Msps search pays. The last row compares the windows above with ideal windows that split
the inputs at the edges, and it includes the short outputs. The rounding and clipping below act on
every output alike and are not part of the check.

The I and Q sums (each between −56 and +56) are scaled separately. For a sum v the output is
``r = sgn(v) · min(7, floor((abs(v) + 2) / 4))``. The sum is thus divided by 4, rounded half away
from zero and clipped symmetrically to ±7. The division by 4 suits a noise-dominated input. For
independent noise samples quantized with the usual 2-bit thresholds (magnitude 3 for about a third
of the samples), the outputs have about 2.3 LSB rms in the real format and 3.0 LSB rms in the
complex format. The 15 levels are then well used, and fewer than 3% of the outputs are clipped.

Snapshot format
---------------

Word w of the snapshot holds outputs 8w to 8w + 7. Output 8w + j takes bits 8j + 7 to 8j, with its
I part in bits 8j + 7 to 8j + 4 and its Q part in bits 8j + 3 to 8j, both 4-bit two's complement.
A capture of L ms writes words 0 to 256·L − 1 in order. Words above them keep whatever an earlier
capture left, and the contents after reset are undefined.

Capture
-------

A request is ``i_snap_capture`` high in a cycle u. It is accepted when all of these hold in cycle u:

* ``o_snap_busy`` is low,
* ``o_snap_read_granted`` and ``i_snap_read_lock`` are low,
* ``i_snap_ms`` is between 1 and 10,
* ``i_snap_start_index`` is at least N(u).

Otherwise it is refused. ``o_snap_refused`` is high in cycle u + 1, and nothing else changes. A start
index that has already passed (less than N(u)) is refused rather than moved to a later sample,
because the acquisition results are referred to the sample that was asked for. Note that a request
made in the cycle of a baseband strobe cannot name the sample of that strobe.

After an accepted request, ``o_snap_busy`` is high from cycle u + 1. The capture is armed until the
baseband strobe of sample ``i_snap_start_index``, where it starts. ``i_snap_cancel`` high in a cycle
v while the capture is armed, including the cycle of that strobe, drops the capture. Nothing is
written, ``o_snap_done`` does not pulse, and ``o_snap_busy`` is low from cycle v + 1. A cancel at any
other time has no effect, so a capture that has started always runs to its end. ``o_snap_done`` is high for one cycle, 2 cycles after the
baseband strobe of the last input sample S + 16,368·L − 1, and ``o_snap_busy`` is low from the cycle
after ``o_snap_done``.

Read
----

The reader owns the RAM while ``o_snap_read_granted`` is high. ``o_snap_read_granted`` is high in
cycle u + 1 when ``i_snap_read_lock`` is high in cycle u and, in that cycle, either
``o_snap_read_granted`` is already high or ``o_snap_busy`` is low. A lock raised while a capture is
armed or running is therefore granted 2 cycles after ``o_snap_done`` at the earliest, and the grant
falls in the cycle after the lock falls. When a request and a rising lock meet in one cycle, the
request is refused and the lock is granted.

A read with ``i_snap_rd_en`` high and address a in cycle u returns word a in ``o_snap_rd_data`` in
cycle u + 2. Reads may be made in consecutive cycles, and the words then follow in the same order
one cycle apart. ``o_snap_rd_data`` is driven by a register and changes only in cycle u + 2 of a
read, so it keeps its value until the word of the next read replaces it. The word of a read made
while granted is delivered even if the lock falls in between. A read while the grant is low is
ignored. A read of an address above 2559, or without the grant, is a fault of the reader.
