Correlator
==========

``mrl_corr`` serves 16 channels with 4 identical lanes. A lane owns 4 channels and visits them one
per cycle after each sample strobe, so the whole array keeps up with one sample every 5 cycles at
81.84 MHz. The channel state sits in flops next to the lanes. A lane reads the state of the channel
in the current slot through a 4-to-1 multiplexer, computes the next state in the same cycle and
writes it back at the end of that cycle. The next visit to the same channel is 5 cycles later, so no
channel state is ever read while a write to it is still in flight.

Files
-----

========================= ========================================================================
File                      Contents
========================= ========================================================================
``mrl_corr.sv``           Frame counter, lane and channel instances, latch bank, mailbox read ports
``mrl_corr_lane.sv``      Visit stage and the four-stage correlation pipeline of one lane
``mrl_corr_channel.sv``   State, command slot, rate and align slots and mailbox of one channel
``mrl_code_gen.sv``       G1/G2 next-state logic with the four-chip window
``mrl_corr_pkg.sv``       State, slot, dump and sum types and the dump boundary test
========================= ========================================================================

Frame
-----

A sample strobe loads the sample, its index, the epoch flag and the lock flags into frame registers
and starts the slot counter. The strobe cycle itself is the command slot. In that cycle every
channel applies its waiting command, an armed channel whose start index equals the new index is
marked running, and the late-start test compares the start index with the new index. Because
commands and starts change state only in the strobe cycle and visits only in the four cycles after
it, the two never write a channel in the same cycle.

A tagged command is compared with the channel's tag before it can enter the slot. In the strobe cycle
the comparison uses the tag that the waiting command produces, which is available from the same
combinational block that applies the slot. A handover idle that arrives in the cycle in which a
firmware idle is applied is therefore dropped, and a firmware start sent in that cycle is taken.
An assertion checks that a tagged command in the slot always matches the channel's tag.

The start index is kept in its own register beside the slot rather than in the slot and again in
the channel state. A command that is taken while the channel will be idle when the slot applies
writes it, and no other command does. An armed channel therefore keeps its start index while later
commands pass through the slot, and a start is always applied with its own index. While the channel
is idle and its slot is empty, the register also follows the command input in every cycle. Its
compares reach the mode and the tag, so they stay known in a gate-level run that starts from X,
without a reset on the 64 bits.

Reset clears only the control fields of a channel (mode, tag, armed, running, restart, bit sync,
profile and spacing with their pending flags) and the valid flags of the slots and the mailbox. The
counters, phases, steps, code generator and pending values are loaded by every start before a visit
reads them, and an idle channel shows none of them at the ports, so they are left out of the reset
to save its gates. A model that resets every field, as the interface description does, therefore
sees the same behaviour at the ports.

Visit stage
-----------

The visit stage holds the feedback part of the channel arithmetic: the 32-bit code NCO, the chip
counter, the code generator step, the 64-bit carrier phase, the ms and bit counters, the bit
alignment, the dump decision and the profile and spacing hand-overs. It also forms the epoch record
and the dump fields, which are written into the latch bank and the mailbox in the same cycle.

The channel does not store where the current dump started. Every ms boundary without a dump moves
ms_in_bit on by one, because an alignment always ends a dump, so the first ms of the dump is
ms_in_bit minus the ms counted since the last dump, modulo 20. The bit counter steps only at a bit
edge, and a bit edge always ends a dump, so the bit count at the start of the dump is the current
bit count.

Two measures keep this single cycle short. The 64-bit apply index compares of the rate and align
slots run one cycle ahead, in the previous slot's visit or in the strobe cycle for slot 0, and leave
registered flags. A slot that takes a new update in that cycle has its flag cleared, because a
legal update always applies to a later sample. The code NCO adds both the kept and the scheduled
code step in parallel, and the flag selects the sum, so the carry into the chip counter starts
straight from the slot multiplexer. Everything that depends on the ms boundary is prepared before the
carry is known, and the carry only selects it. The longest remaining path runs from the slot select
through the 4-to-1 multiplexer, the 32-bit code adder and the boundary selects into the channel
state.

The code generator keeps the chip bits c − 1, c, c + 1 and c + 2 in a four-bit window, and its G1
and G2 registers stand at chip c + 2. On a chip carry the registers step once and the new chip
c + 3 shifts into the window. At a start the window is built in one cycle from the seed. Chip −1
comes from one reverse step of G1 and G2, in which the lost stage 10 is recovered from the feedback
bit, and chips 1 and 2 come from two forward steps.

Correlation pipeline
--------------------

Only the accumulation runs behind the visit, in four registered stages per lane.

===== ========================================================================================
Stage Work
===== ========================================================================================
1     Carrier wipe (3-bit table times 4-bit sample), the three replica positions with their chip
      carry or borrow, selection of the two window chips of each replica, and each position plus
      the code step, of which the carry and bits 22 to 31 are kept
2     Chip boundary test and weight of each replica (clamp to 64)
3     Six products of wiped sample and replica (6 by 8 bits)
4     Six 32-bit accumulator adds into the slot's accumulator set, and on a dump into the mailbox
===== ========================================================================================

The pipeline carries the slot, the lowest bit of the run tag, a restart flag and a flag that the
dump goes to the mailbox. The restart flag is set for the first sample of a run and for the sample
after every dump, and stage 4 then adds the product to zero instead of the stored sums. The
accumulators are therefore never cleared. At stage 4 the sums are written into the mailbox only if
the carried tag bit still equals that of the channel's tag. This drops a dump that was in flight
when ``CMD_IDLE`` was applied. One bit is enough because strobes are at least 5 cycles apart, so at
most one command slot lies between a visit and its stage 4, and a running channel changes its tag
there only by one idle. A simulation assertion compares the one-bit test with the full tag. The
accumulators of a slot are read and written only at stage 4, again 5 cycles apart.

Mailbox and latch bank
----------------------

The dump fields other than the sums are written into the mailbox in the visit cycle, and the sums
and the pending flag four cycles later. A dump is written only when the mailbox is empty at the
visit, which it always is in correct operation. The latch bank has one record per channel and is
written in the visit cycle of the epoch sample. The lanes write every record as if the channel ran,
together with a flag that says whether it did, and the read port shows a record without the flag as
mode ``MODE_IDLE``, its tag and zeros. The zeros are thus formed once at the read port and not in every
lane. ``o_latch_busy`` holds the bank from the cycle after the epoch strobe until a release that
comes after ``o_latch_done``.

Resources
---------

The flop count follows from the RTL as listed below. The command slot counts only the fields that
are read, because synthesis removes the channel, tag and start index fields of the stored command.

========================================= ============ ==============
Storage                                   Bits         Count
========================================= ============ ==============
Channel state                             264          16
Command slot                              148          16
Start index                               64           16
Rate and align slots                      200          16
Mailbox                                   318          16
Latch record and its run flag             161          16
Lane pipeline and accumulators            about 1,070  4
Frame registers                           about 100    1
========================================= ============ ==============

That is about 23,000 flops, nearly all of them per channel. ``make synth-unit UNIT=mrl_corr`` maps
the unit to 137,555 cells with 22,751 flops and meets setup after buffering. The section Correlator
alone of Synthesis and timing compares these figures with those of the design before the area cuts.
The unit has not been placed. The mailboxes and the latch bank stay in flops because their read
ports are combinational, and the command slots because every channel applies its slot in the same
strobe cycle.

Verification
------------

The unit testbench (``dv/corr``) contains a reference model of the channel arithmetic written from
the interface section and checks every dump and every latched record bit-exactly, at full size and
with 4 channels on 2 lanes. The SymbiYosys job ``formal/corr/mrl_corr.sby`` proves lane-slot
delivery and latch atomicity for 4 channels on 2 lanes by k-induction with depth 8, assuming only a
reset in the first cycle and sample strobes at least 5 cycles apart. Each property is also a
concurrent assertion in simulation.

================================ =================================================================
Property                         Statement
================================ =================================================================
``visit_once``                   A channel is visited at most once between two strobes
``visit_every_sample``           A running channel has been visited when the next strobe comes
``visit_own_slot``               Channel ch is visited only in slot ch / ``NUM_LANES_P``
``latch_same_sample``            Every record of an epoch is written from the epoch sample
``latch_complete``               At ``o_latch_done`` every channel has written its record
``latch_only_busy``              The bank is written only while ``o_latch_busy`` is high
``latch_frozen``                 After ``o_latch_done`` the bank is not written until the next epoch
================================ =================================================================

===================== ===========================================================================
Test                  What it checks
===================== ===========================================================================
``corr.codes``        The generated codes of PRN 1 to 32 equal the phase-selector codes, and their
                      cross-correlations take only the values −65, −1 and 63
``corr.sweep``        Early minus late changes at every 1/256 chip step of code phase at 0.1 chip
                      spacing against a 2 MHz band-limited code, and E, P and L each change at
                      every 1/1024 chip step
``corr.restart``      Idle and restart of one channel with a pending dump, a dump in the pipeline
                      and a scheduled update, while the other channels track
``corr.stale_idle``   A channel in acquire mode is idled and restarted in track by firmware. The
                      old run's tagged idle comes in the strobe cycle that applies the firmware
                      idle, in which firmware also sends the new start, and again long after the
                      restart. Both must be dropped and the new run must keep running. An idle
                      tagged with the current run must be taken.
``corr.bit_sync_*``   Alignment, dumps of 2 to 20 ms and profile changes in the middle of a bit
``corr.random_*``     Random commands, updates, epochs, dump lengths and strobe spacing
``corr.reset_*``      Reset in the middle of traffic and a start in the first cycle after it
===================== ===========================================================================

Measured results
----------------

These figures come from ``make test-corr`` with the fixed seeds of the testbench.

=============================================== ===============================================
Measurement                                     Result
=============================================== ===============================================
Cross-correlation shares, 496 pairs x 1023      −65: 11.72 %, −1: 74.99 %, 63: 13.29 %, other: 0
Flat E−L steps in 63 steps of 1/256 chip        0 (point-sampled replicas on the same signal: 55)
Unchanged E, P or L sums in 15 steps of 1/1024  0
Dumps and records checked, full-size random run 451 dumps, 36,704 records, 0 mismatches
Dumps and records checked, small random run     185 dumps, 19,480 records, 0 mismatches
=============================================== ===============================================
