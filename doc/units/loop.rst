Loop engine
===========

``mrl_loop`` closes the carrier and code loops of all 16 channels with one sequenced engine. The
engine takes one track dump at a time from the correlator mailboxes, runs the discriminators, the
loop filters and the lock and bit-sync bookkeeping on a single multiplier, a CORDIC, a divider and
one wide accumulator, and decides every write of the dump in one commit cycle. The loop state of all channels is kept in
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
``mrl_loop_engine.sv``    Sequencer, prompt normalization, ratios, state load and write-back of one
                          dump
``mrl_loop_shared.sv``    Multiplier, CORDIC and divider of the engine, the product sums and the
                          CORDIC results
``mrl_loop_operands.sv``  Operand select of the multiplier, CORDIC and divider (combinational)
``mrl_loop_filter.sv``    Program and 76-bit accumulator of the loop filters and starting rates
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
1     Starting rates, when an init for this run is pending (two products) 7
2     Restart check, prompt normalization to 16 bits                      3
3     Eleven products: prompt powers, cross and dot products, pair sums   15
      and the phase lock numerator, summed as they arrive
4     Phase lock, FLL and power ratios on the divider                     3 x 19
5     Wait for the CORDIC chain, DLL ratio on the divider                 20
6     Error scaling and lock thresholds (four products)                   8
7     Filter program: integrators, carrier step, aiding and code step     37
8     Lock windows, histogram and data bit                                1
9     Commit                                                              2
10    Write back the 14 state words                                       14
===== =================================================================== ===============

The CORDIC chain ends 52 cycles after the normalization, long before the third division, so the
wait of step 5 is a single cycle. The load and the write-back each take one more cycle for every
status read that meets them. With the pop cycle and no status read, the steps add up to 173
cycles from the pop to the last word written, or 180 with the starting rates. A status read in
every other cycle, the most the register block can make, adds at most 28 cycles, so the worst case
is 208 cycles against the bound of 256. The loop bench measures at most 184 cycles from a pop to
its update (``make test-loop``, test ``loop.service_bound``). The engine counts the cycles of every service, and an assertion fails
past 255.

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
in the second stage, so no stage holds a full 18x18 array. Each product carries a tag naming where
it goes, which lets the sequencer issue one product a cycle and take each one two cycles later.
The products of step 3 are summed into the divider operands as they arrive, on one 37-bit adder,
so no product is stored. The phase lock numerator ``i2*i2 - q2*q2`` is issued as the single product
``(i2 + q2) * (i2 - q2)``, and the cross product as ``i1*q2 + (-q1)*i2``, so every arrival is an
addition. The CORDIC keeps 36-bit x and y and a 24-bit angle and runs 16 iterations in 17 cycles,
and its three operand pairs pass through one pair of negators. The divider keeps a 39-bit remainder
and produces 17 quotient bits in 18 cycles. The phase lock, FLL and DLL ratios share one magnitude
on the dividend side and one negation of the quotient. The FLL dividend is ``min(|cross|, p)``, and
the sign of its quotient is that of cross, flipped when the dot product is negative. This equals the
clamped c of the specification, whose magnitude is the same and whose sign only matters when the
quotient is not zero.

The loop filters, the carrier aiding and the starting rates run as a fixed program on one 76-bit
adder with two registers, the accumulator and a term sum ``y``. Every filter product is issued two
cycles before the tick that adds it and is shifted left by ``32 - shift`` on its way in, so the
multiplier result is never stored. The integrator steps of a filter state share the factor L, so
the program sums the gain terms into ``y``, multiplies ``y`` by L on the accumulator in five ticks
(doubling and adding, high bit of L first), and adds the state, for example
``w1 = sat64(w1 + L * (w2 + t(pll_c1, ep) * 2^(32 - shift) + t(fll_c1, ef) * 2^(32 - shift)))``.
This is the exact sum of the specification, reordered, and no partial sum exceeds 74 bits. A
proportional term is the same shifted product taken 32 bits lower, because
``(t * 2^(32 - shift)) >>> 32`` equals ``t >>> shift``. The subtraction of the starting rates is made
as ``init_code + ~(AID + 2^28 - 1)``, so the adder has no carry input.

========= ===================================================================================
Ticks     Work of the filter program
========= ===================================================================================
0 to 10   Rate terms into ``y``, ``L * y`` on the accumulator, add and clamp ``w2``
8 to 19   Frequency terms and the new ``w2`` into ``y``, ``L * y``, add and clamp ``w1``
17 to 26  Code term into ``y``, ``L * y``, add and clamp ``v``
25 to 28  ``(w1 >>> 32) + kp0``, clamped to the carrier step
29 to 36  Carrier aiding from the new carrier step, code step
========= ===================================================================================

The dump-length scaling of the filter needs no multiplier and no shifter of its own. The 76-bit
width keeps every sum of the program exact before it is clamped, for any gain or dump length.

The 32-entry data-bit FIFO (69 bits an entry, 2,208 bits) stays in flops. The narrowest dual-port
macro holds 64 words, so the FIFO would need three ``RM_IHPSG13_2P_64x32`` macros and an output
register. The synthesis and timing document compares the two.

Timing
------

Every tick of the filter program holds one wide carry chain. The operands come from registers,
except the arriving product, which passes the order gate and a six-level left shifter before the
adder. A clamp reads the accumulator register in the tick after the sum, so no cycle holds both
the carry chain and a saturation. The power sums take the product register through one 37-bit adder.
The commit check compares the 12-bit tag of every channel with the dump's tag in parallel, so each
channel's flag write enable depends only on its own tag, its own idle pulse and a registered
one-hot channel select. The RAM output arrives about 5.3 ns after the clock at the slow corner. On
its way into the engine's state register it passes only the zero mask and the word select, and on
its way to the register block only the status format and the answer hold multiplexer.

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
``a_multiplier_step``           a multiplier operand is issued only in an issue or drain step or a
                                filter or starting-rate program
``a_term_arrives``              every product of a program arrives at a tick that adds it
``a_one_destination``           a tick of a program writes the accumulator or ``y``, not both
``a_align_once``                the bit-sync alignment is raised at most once per run
``a_align_unsynced``            the alignment is raised only before the dump is bit-synchronized
``a_push_synced``               a data bit is pushed only at the end of a synchronized bit
``a_loss_needs_lock``           a loss of lock is reported only for a channel that held a lock
``a_leader_order``              the histogram leader count never falls below the runner-up
=============================== ============================================================
