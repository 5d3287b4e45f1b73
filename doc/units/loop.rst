Loop engine
===========

``mrl_loop`` closes the carrier and code loops of all 16 channels with one sequenced engine. The
engine takes one track dump at a time from the correlator mailboxes, runs the discriminators, the
loop filters and the lock and bit-sync bookkeeping on a single multiplier, a CORDIC and a divider,
and decides every write of the dump in one commit cycle. The loop state of all channels is kept in
one single-port SRAM. Its arithmetic is specified bit for bit in the tracking loop arithmetic
section of the interface specification, and this section describes how the hardware carries it
out.

Files
-----

========================= ==========================================================================
File                      Contents
========================= ==========================================================================
``mrl_loop.sv``           Round-robin mailbox service, state RAM and its arbiter, lock flags,
                          starting rates, commit, updates, status reads
``mrl_loop_engine.sv``    Sequencer, result registers and filter state of one dump
``mrl_loop_operands.sv``  Operand select of the multiplier, CORDIC and divider (combinational)
``mrl_loop_detect.sv``    Lock windows, bit-sync histogram and data-bit sums (combinational)
``mrl_loop_mult.sv``      Two-stage 18x18 signed multiplier with a result tag
``mrl_loop_bit_fifo.sv``  32-entry data-bit FIFO in flops
``mrl_loop_pkg.sv``       Settings, status, init, data-bit, channel state and engine types, and the
                          packing of the channel state into RAM words
``mrl_loop_math_pkg.sv``  Saturation, dump-length scaling, reciprocal and normalization helpers
``mrl_cordic.sv``         Iterative vectoring CORDIC, one iteration a cycle (in ``rtl/common``)
``mrl_divider.sv``        Iterative restoring divider, one quotient bit a cycle (in ``rtl/common``)
========================= ==========================================================================

Service
-------

The arbiter scans the track mailbox flags from the channel after the last one served. It holds
``o_mbox_sel`` for one cycle and captures the entry and pops the mailbox in the next, so the
mailbox read may be combinational or registered. The engine then works on private copies of the
dump, the channel state and the profile named by the dump. The state is loaded from the RAM at the
start of the service. Nothing is written until the commit cycle, where the run tag of the dump is
checked against the channel's tag from ``mrl_corr`` and against ``i_went_idle``. A dump that fails
the check costs its service time and leaves no trace. A dump that passes updates the flags, sends
its update and pushes its data bit at once, and the engine then writes the state back to the RAM
before it takes the next dump.

The engine runs these steps in order. The CORDIC chain (prompt, then early, then late) starts
with the normalization and runs beside the multiplier and divider steps.

===== =================================================================== ===============
Step  Work                                                                Cycles
===== =================================================================== ===============
0     Load the 14 state words                                             15
1     Starting rates, when an init for this run is pending (two products) 8
2     Restart check, prompt normalization to 16 bits                      2
3     Ten products: prompt powers, cross and dot products, pair sums      13
4     Phase lock, FLL and power ratios on the divider                     3 x 19
5     Wait for the CORDIC chain, DLL ratio on the divider                 19 or more
6     Error scaling and lock thresholds (four products)                   7
7     Seven gain products                                                 10
8     Dump-length scaling of the five integrator steps                    6
9     Rate and frequency integrators, carrier step                        5
10    Carrier aiding (two products) and code step                         7
11    Lock windows, histogram and data bit                                1
12    Commit                                                              2
13    Write back the 14 state words                                       14
===== =================================================================== ===============

The load and the write-back each take one more cycle for every status read that meets them. The
loop bench measures at most 178 cycles from a pop to its update (``make test-loop``, test
``loop.service_bound``), against a bound of 256 that also covers the write-back. The engine counts
the cycles of every service, and an assertion fails past 255.

Channel state RAM
-----------------

The 667 bits of a channel's state are split into the run flag (``started``) and the two lock flags,
which stay in flops because ``mrl_corr`` and the register block read the lock flags in every cycle,
and 664 bits that are stored in the RAM. The RAM is ``mrl_ram_1p`` with 256 words of 48 bits, so
synthesis places one ``RM_IHPSG13_1P_256x48`` macro, the smallest IHP macro that holds 16 x 664 bits.
Channel c owns the 16 words from address 16c, of which words 0 to 13 are used.

Words 0 to 6 hold the field of status item 0 to 6 in their low bits (for example word 5 holds
``carrier_step`` in bits 31:0), so a status read needs one word. The remaining fields fill the upper
bits of these words and all of words 7 to 13 in the order of ``loop_ch_private_t``.
``pack_state`` and ``unpack_state`` in ``mrl_loop_pkg`` define the layout.

The RAM has no reset. A channel whose ``started`` flag is clear reads its words as zero, so reset and
``i_went_idle`` clear a channel by clearing three flops. The engine loads the words into its own
state register one per granted cycle and writes them back from it after a commit. It writes nothing
after a dump that fails the commit check.

A status read from the register block is a request in one cycle and an answer in the next. It takes
the RAM port in its request cycle, and the engine waits that cycle. While the engine writes back a
channel, the RAM holds a mix of old and new words of that channel, so a status read of it takes
its word from the engine's state register instead. The answer is held in a register until the next
request, because the RAM output changes with the engine's next access.


Resources
---------

The multiplier splits its second operand into two 9-bit halves and adds the two partial products
in the second stage, so no stage holds a full 18x18 array. Each product carries a tag naming its
result register, which lets the sequencer issue one product a cycle and collect them two cycles
later. The CORDIC keeps 36-bit x and y and a 24-bit angle and runs 16 iterations in 17 cycles. The
divider keeps a 39-bit remainder and produces 17 quotient bits in 18 cycles.

The dump-length scaling (a multiply by a 5-bit length) is built from shifts and adds on the 76-bit
filter path and takes one cycle per integrator step. The filter sums are 76 bits wide and saturate
to 64 bits, so no intermediate wraps for any gain or dump length.

The 32-entry data-bit FIFO (69 bits an entry, 2,208 bits) stays in flops. The narrowest dual-port
macro holds 64 words, so the FIFO would need three ``RM_IHPSG13_2P_64x32`` macros and an output
register. The synthesis and timing document compares the two.

Timing
------

The wide filter arithmetic is spread over single-purpose cycles so that no cycle holds more than
one wide carry chain and a saturation. The dump-length scaling and the variable left shift of an
integrator step sit in two pipelined cycles, the scaled rate integrator and the two frequency steps
are summed in a cycle of their own before the 76-bit saturating add into ``w1``, and the carrier
aiding product is summed into a register before the code step uses it. The commit check compares
the 12-bit tag of every channel with the dump's tag in parallel, so each channel's flag write
enable depends only on its own tag, its own idle pulse and a registered one-hot channel select.
The RAM output arrives about 5.3 ns after the clock at the slow corner. On its way into the engine's
state register it passes only the zero mask and the word select, and on its way to the register
block only the status format and the answer hold multiplexer.

Assertions
----------

=============================== ============================================================
Assertion                       Checks
=============================== ============================================================
``a_service_bound``             a dump and its write-back are finished within 255 cycles of
                                its start
``a_ram_one_owner``             the engine is not granted the RAM in a cycle with a status read
``a_store_single_channel``      a write-back happens only while its channel is being served
``a_store_after_commit``        a commit is always followed by the write-back
``a_read_in_load``              RAM read data reaches the engine only while it loads
``a_no_write_after_idle``       no commit for a channel that went idle during its service
``a_pop_pending``               a pop only of a channel with a pending track dump
``a_pop_track_mode``            the popped dump was made in track mode
``a_one_in_service``            no dump starts while another is in service
``a_start_idle`` (each unit)    the CORDIC, divider and engine are started only when idle
``a_dividend_range``            the divider is never given a dividend above twice the divisor
``a_x_positive``                the CORDIC is started with a non-negative x
``a_count_range``               the FIFO level never exceeds 32
``a_pointer_gap``               the FIFO pointers differ by the level
``a_drop_when_full``            a push into a full FIFO pulses the overflow output
``a_one_cordic_start``          the CORDIC is started only by the normalization or a finished angle
``a_divider_step``              the divider is started only in one of the four division steps
``a_multiplier_step``           a multiplier operand is issued only in an issue or drain step
``a_align_once``                the bit-sync alignment is raised at most once per run
``a_align_unsynced``            the alignment is raised only before the dump is bit-synchronized
``a_push_synced``               a data bit is pushed only at the end of a synchronized bit
``a_loss_needs_lock``           a loss of lock is reported only for a channel that held a lock
``a_leader_order``              the histogram leader count never falls below the runner-up
=============================== ============================================================
