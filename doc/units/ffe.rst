Fine frequency and handover
===========================

``mrl_ffe`` turns an acquisition result into a tracking channel. A start engine works out the
start command of one request at a time, a dump engine serves the acquire-mode mailboxes of all
channels, and a small context per channel holds the run between the two. The working sums of
each channel are kept in one SRAM macro behind ``mrl_ram_1p``. Throughput is low (one
request every few microseconds, at most 16 dumps per ms), so both engines are sequenced and share
iterative arithmetic units instead of multipliers. The interface specification gives the
arithmetic and the port behaviour bit-exactly. This section describes how the unit is built and
what you must keep in mind when you integrate it.

Structure
---------

==================== ===========================================================================
Module               Contents
==================== ===========================================================================
``mrl_ffe``          request check, channel states, tags and outcomes, command and update ports
``mrl_ffe_start``    start engine: carrier aiding, peak interpolation, code period, start epoch
``mrl_ffe_dump``     mailbox scan, sums RAM, prompt power and phase, median flip test, frequency
                     correction
``mrl_ffe_mult``     shift-add multiplier, one multiplier bit per cycle
``mrl_ffe_sqrt``     integer square root, one root bit per cycle
``mrl_cordic``       shared vectoring CORDIC (own copy in ``mrl_ffe_dump``)
``mrl_divider``      shared restoring divider (own copy in ``mrl_ffe_start``)
==================== ===========================================================================

Types and constants are in ``mrl_ffe_pkg``. Multiplies by constants that have few set bits (1,023,
16,368 and 4,100) are shifts and adds. Every other multiply goes through ``mrl_ffe_mult``.

Request check
-------------

The refusal is decided in the request cycle from the ports, as the interface specification requires,
so its logic lies between unit inputs and ``o_refusal``. The age test N − S < 2^26 therefore uses no
64-bit subtraction. N and S are split at bit 26, and the carry of their low parts, from the held
next index or from the strobe's index plus one, tells whether the high part of S must equal that of
N or lie one below or one above it. This takes a 26-bit adder for each candidate of N, equality
tests and carry-free tests of S + 2^26 against N in the high parts, and ``i_bb_valid`` picks the
result.

Start engine
------------

The engine holds one request. It runs these steps in order, each waiting for the unit before it:

====================== ========================== ============
Step                   Unit                       Cycles
====================== ========================== ============
carrier aiding A       multiplier, 47 × 32 bits   33
A squared              multiplier                 33
three square roots     square root, 16 bits       3 × 17
peak fraction          divider, 11-bit quotient   12
periods times P        multiplier                 33
epoch advance          66-bit adder               1 to 7
code fraction          multiplier                 33
====================== ========================== ============

The command is ready about 200 cycles after the request and waits in the engine until it is sent.
The period P, the estimate j0 and the epoch offset T are formed from shifts and adds while the
square roots run. The 66-bit epoch E is signed, because T is negative for a peak within half a
sample of chip 0.

A request is refused while the engine is busy (``START_BUSY``), so firmware that hands over several
PRNs must wait for ``HO_STATUS.START_BUSY`` to fall between requests.

Dump engine
-----------

The engine serves one dump at a time in the same way as the loop engine: scan, select for one
cycle, capture and pop in the next. A dump whose context is not in the acquire state or whose tag
does not match is popped and dropped at once. For the others, the CORDIC and the two squares run
side by side (26 cycles each for the squares, 17 for the CORDIC), so a sum takes about 60 cycles.
The fifth sum goes on through a two-stage sorting network, the median and flip test, the weighted
sum, and two more multiplies for the correction and the carrier aiding. It takes 115 cycles, so 16
fifth sums that arrive together are all answered within 1,900 cycles, well inside the 1,024-sample
(5,120-cycle) update delay.

The engine takes the state and tag of its channel when it captures the dump. The apply index of the
update is formed in the check step from the captured sample index, so no adder drives ``o_upd``. The
engine reads the channel's three sums words while the first square runs, updates them in its own
registers when the angle is ready, and offers the commit in one cycle. The top level keeps the
commit only after the run tag checks of the interface specification, and the engine then writes the
three words back in the three cycles that follow. The fifth sum ends the run, so its words are never
written back.

Channel contexts
----------------

Each channel keeps its state and run tag in flops, with the outcome and PRN of its last handover,
because the status port shows every channel at once. Writes to one context come from one place per
cycle, in this priority: late start, idle, request, start issue, start cancel and the commit of a
fifth sum. Only one channel can be in the starting state at a time, which an assertion checks.

The working sums are in a 64 × 64 single-port RAM (``RM_IHPSG13_1P_64x64_c2_bm_bist``), four
addresses per channel, of which three are used:

====== ============================================== =====
Word   Fields                                         Bits
====== ============================================== =====
0      carrier step, sum count, last phase            55
1      the three phase steps                          60
2      power sum                                      54
====== ============================================== =====

The port serves three users, in this priority:

* the write-back of a kept commit, in the three cycles after the commit,
* the reads of a dump in service, in the first three cycles of the prompt I square,
* the start write, which sets word 0 to the carrier step of the start command with a zero count.

The next service cannot reach its reads until the fourth cycle after a commit, so the write-back
and the reads never meet, and a start waits at most six cycles. The RAM is not reset. The start
writes only word 0 (carrier step, zero count and zero phase), so the engine takes the power sum as
zero while the count is zero. The phase steps left by an earlier run are never used, because the
first sum of a run writes no phase step and the fifth reads only steps written by the second to
fourth. A start write is pending for a few cycles only,
while the channel's first dump comes at least 1 ms later, and an assertion checks that no read
meets a pending start of the same channel.

Integration
-----------

Connect ``o_cmd_valid``/``o_cmd`` to ``i_ffe_cmd_valid``/``i_ffe_cmd`` of ``mrl_corr``,
``o_upd_valid``/``o_upd`` to its ``i_ffe_upd`` port, the mailbox signals to its ``ffe`` mailbox
port, and ``i_cmd_busy``, ``i_ch_status``, ``i_went_idle`` and ``i_late_start`` to the matching
outputs of ``mrl_corr``. ``o_result_prn`` and ``i_result`` go to the second result port of
``mrl_acq``. ``o_init_valid`` and ``o_init`` go to ``i_init_valid`` and ``i_init`` of ``mrl_loop``,
which the register map also drives. Both can pulse in the same cycle, so the merge must give one
of them the port and hold the other for a cycle. An init for the run that ``mrl_ffe`` hands over is
used only by the first track-mode dump, which comes about 15,000 samples after the update, so a
delay of a few cycles is harmless.

The ``CMD_IDLE`` of a weak handover carries the run's tag with ``tag_valid`` set, and ``mrl_corr``
drops it when the channel has moved to another run. Any other block that sends channel commands must
drive ``tag_valid`` low. The power threshold that judges the fifth sum resets to
``POWER_THRESHOLD_RESET`` in ``mrl_ffe_pkg``, which suits the real input format. The handover
register section gives its derivation and says how to set it for the complex format.

Note these combinational paths, which the block-level timing constraints must allow for:

* ``i_ch_status``, ``i_cmd_busy``, ``i_went_idle`` and ``i_late_start`` to ``o_cmd_valid``,
  ``o_upd_valid`` and ``o_init_valid``, because a command must not leave in the cycle its channel
  goes idle, and the same ports to the ``op``, ``channel``, ``tag_valid`` and ``tag`` fields of
  ``o_cmd``, which a weak idle sets,
* ``i_cfg``, ``i_result``, ``i_ch_status``, ``i_cmd_busy``, ``i_went_idle``, ``i_bb_valid`` and
  ``i_bb_index`` to ``o_refusal`` and ``o_status``, which decide PSLVERR in the access cycle of
  ``HO_REQUEST``.

A weak idle leaves every other field of ``o_cmd`` at the value of the start engine's command, so the
run checks of a commit reach 19 command bits instead of the whole command.

Accuracy
--------

The peak fraction is rounded to 1/256 of a 2.048 Msps sample (0.03 input sample), and the code
period carries the second-order term of the code Doppler, so the start epoch error from the
arithmetic stays near 0.01 input sample over the whole 4.1 s age range. The interpolation assumes a
triangular correlation peak. The 2.048 Msps integrate-and-dump and the sampled replica round the
top of the peak, which leaves an error of up to about 0.2 input sample (0.012 chip) that depends on
where the epoch falls within an output sample.
The frequency arithmetic adds at most about 1 carrier NCO unit to the rounding of the CORDIC angles,
so the frequency error is set by the noise on the five prompt sums.

Assertions
----------

The modules check that no iterative unit is started while busy, that the epoch advance ends within
7 steps, that the peak fraction stays within half a sample, that the start sample is never before
N(u) + H, that a start is sent only into a free slot of an idle channel, that every update leaves
before its apply sample, that each dump is served within 256 cycles, and that every served sum is
1 ms long. On the sums RAM they check that a write-back never meets a read, that a start write
never finds another one pending or meets a read of its own channel, and that all three words are
loaded before the angle step.
