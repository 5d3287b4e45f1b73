FFT
===

``mrl_fft`` is a radix-2² single-path delay feedback (SDF) pipeline. It takes one complex point per
advance and keeps every stage busy, so transforms follow each other without a gap. Each stage is a
radix-2 butterfly with a delay line of D = 2^(L − 1 − s) points, and every second stage also
rotates a quarter of its points by ∓j. A full twiddle multiplier follows every pair of stages
except the last pair. With L = 11 the five pairs are followed by a final radix-2 stage of delay 1.
The interface specification gives the arithmetic bit-exactly. This section describes how the unit
is built and what you must keep in mind when you integrate it.

Structure
---------

========================== =========================================================================
Module                     Contents
========================== =========================================================================
``mrl_fft``                input register, pre-shift, stage chain, output index, framing checks
``mrl_fft_butterfly``      position counter, ∓j rotation, butterfly with halving, output tags
``mrl_fft_delay``          delay line, in flip-flops below 64 points and in a 2P RAM from 64 up
``mrl_fft_twiddle_mult``   twiddle exponent, octant table lookup, four-stage complex multiply
``mrl_fft_twiddle_pkg``    octant tables per group, from ``scripts/gen_fft_twiddle.py``
========================== =========================================================================

The ports go straight into an input register, and the pre-shift works between that register and
the first stage, so a caller can feed the unit from a RAM output. Every register in the data path
moves only on an advance (``i_valid`` or ``i_flush``), so the pipeline is a fixed chain of Λ
advances, and gaps in the input cost nothing but time. Each point carries three tag bits (valid,
first, inverse) through the chain. A stage does not need the input counter of the unit. It follows
the position of its own input with a counter that is cleared by the first tag.

Stages
------

For its first D points a stage writes the input into the delay line and sends out the words that
leave it. For the next D points it adds and subtracts the input and the delayed word, sends out the
halved sum, and writes the halved difference back. The differences of the last group leave during
the D advances after the transform ends. A drain counter marks those outputs valid and gives them
the direction of the transform they belong to, so a new transform, or a flush of any length, can
follow at once.

Odd stages rotate a point by −j (or +j for an inverse) when its position bits log2(D) and
log2(D) + 1 are both set. This is a swap of the parts and a negation, with no multiplier.

Delay lines
-----------

========= ================= ==================================================
Stage     Delay (L = 11)    Storage
========= ================= ==================================================
0         1,024             2P 1024×32 macro, 1,023 words used
1         512               2P 512×32 macro, 511 words used
2         256               2P 256×32 macro, 255 words used
3         128               2P 256×32 macro, 127 words used
4         64                2P 64×32 macro, 63 words used
5 to 10   32 down to 1      flip-flop shift registers, 63 words in all
========= ================= ==================================================

A RAM delay line keeps D − 1 words in a ring and the last word in an output register. The 1024-word
2P macro needs about 7.5 ns from clock to output at the slow corner, which leaves no room for the
butterfly behind it. The ring reads one word ahead of the write pointer, so the word for the next
advance is on the RAM output, which keeps it until the next read. No cycle reads the word that is
being written, because the macros have no defined read-during-write behaviour. Note that the unit
relies on ``mrl_ram_2p`` holding ``o_rdata`` between reads, as the macros do.

Twiddle multiplier
------------------

The exponent comes from the position counter as the offset times the bit-reversed quarter, with
adds only. It is folded into the first octant, and each multiplier holds the octant of its own
group, so a multiplier of group G holds a cosine table and a sine table of G/8 entries. The values
are every (2,048/G)-th entry of the 2,048-point octant, and the 45 degree entry, which would need
one more address bit, is a constant. ``scripts/gen_fft_twiddle.py`` writes the tables for G = 8 to
2,048 into ``mrl_fft_twiddle_pkg``, and you must rerun it rather than edit the package.

=========== =========== =================================================
After stage Group G     Tables (L = 11)
=========== =========== =================================================
1           2,048       256 × 16 cosine and 256 × 15 sine
3           512         64 entries each
5           128         16 entries each
7           32          4 entries each
9           8           1 entry each
=========== =========== =================================================

The cosine table of the first multiplier is 4,096 bits, exactly the flow's limit for an inferred
memory. Yosys infers the tables as ROMs and maps them to logic, and a wider or deeper table would be
refused by the flow.

The multiplier has four register stages:

1. The table index, the 45 degree flag and the octant are registered with the operands.
2. The table value is unfolded by octant. The operands, their sum a + b, the cosine c and the
   twiddle sums c − s and c + s are registered. An inverse swaps the two sums, which conjugates
   the twiddle without a negation.
3. The parts are formed as re = c(a + b) − b(c − s) and im = c(a + b) − a(c + s), which takes
   three products instead of four. Each twiddle factor is recoded in radix-4 Booth digits, so a
   product has 9 rows. A carry-save tree of full adders (generate block ``g_tree``) reduces the
   rows of c(a + b) and a constant row to two words, and a second tree adds the rows of each
   part's own product. The bits of both words below the rounding point are added at once, and
   only their carry is registered with the upper 17 bits of each word.
4. The upper words and the carry are added, which gives the rounded part, and the result is
   limited to 16 bits.

The multiply is therefore split over two register stages, as the 81.84 MHz clock requires. The
rows drop their sign extension. Each row has its sign bit inverted, and the constant row
subtracts the offset that this adds to every row and also carries the rounding term 2^14. Every
step is exact modulo 2^32, which holds every part, so the result is the same as that of a plain
multiply.

The multiplier of an 8-point group (the last one at L = 11) takes a shorter path. Each twiddle
part there is 0, ±2^15 or ±23,170, and both parts have the same size. Stage 2 registers the sums
of the operands taken with the signs of the twiddle parts, and stage 3 multiplies each sum by
23,170 or 2^15 with shifted rows in a carry-save tree.

Timing and area
---------------

``make synth-fft`` synthesizes the unit at L = 11 with the settings of the full design flow,
buffers it with ``repair_design -pre_placement`` and times it at the slow corner (1.08 V, 125 °C)
without placement or wire parasitics. The port budgets are those of the full design. The figures
below are from that target and are an estimate, not a sign-off run.

=========================================== ==================================================
Item                                        Result
=========================================== ==================================================
Worst setup slack                           +4.47 ns, from the 1024-word RAM to its output
                                            register
Worst setup slack into the twiddle products +5.58 ns, through the advance enable tree
Cells                                       57,152, of which 4,221 are flip-flops
Twiddle multipliers                         34,429 cells
Standard-cell area                          about 0.75 mm²
SRAM macros                                 five 2P macros, about 0.66 mm²
=========================================== ==================================================

The advance enable reaches about 4,200 flip-flops and the five macros, so the estimate assumes that
the feeding unit drives ``i_valid`` and ``i_flush`` from registers. The twiddle lookup has a
register stage of its own, so the table decode never shares a cycle with the exponent and the
octant fold.

Assertions
----------

========================================= ========================== ========================================
Assertion                                 Module                     Checks
========================================= ========================== ========================================
``a_valid_flush_exclusive``               ``mrl_fft``                no point and flush in one cycle
``a_first_starts_transform``              ``mrl_fft``                ``i_first`` only on point 0
``a_points_follow_first``                 ``mrl_fft``                point 0 always has ``i_first``
``a_flush_between_transforms``            ``mrl_fft``                no flush inside a transform
``a_inverse_held``                        ``mrl_fft``                direction and shift held in a transform
``a_input_guard_bit``                     ``mrl_fft``                pre-shifted parts within ±2^14
``a_no_overflow``                         ``mrl_fft``                no saturation in any stage
``a_outputs_held``                        ``mrl_fft``                outputs held between output points
``a_output_count``                        ``mrl_fft``                output point 0 always has ``o_first``
``a_drain_first_half``                    ``mrl_fft_butterfly``      drain never meets a second half
``a_first_at_zero``                       butterfly and multiplier   the first tag arrives at position 0
``a_no_overflow``                         butterfly and multiplier   rotation and product never saturate
``a_no_read_of_written_word``             ``mrl_fft_delay``          RAM ring never reads the written word
``a_line_shifts_in``                      ``mrl_fft_delay``          flip-flop line takes every input
========================================= ========================== ========================================

``a_outputs_held`` is checked from the second cycle after a reset, because the reset moves the held
``o_index`` of a transform that was being read out.

Verification
------------

The unit bench in ``dv/fft`` runs four instances at once (L = 4, 5, 6 and 11) and dumps every input
and output point into ``build/fft``. ``make test-fft`` builds and runs it, and
``dv/fft/fft_check.py`` then compares every transform in three ways:

* bit-exactly against ``dv/fft/fft_model.py``, a NumPy model written from the interface
  specification,
* against ``numpy.fft`` in floating point with the documented scaling, within the error bound
  below,
* for framing, with N points per transform in bit-reversed order, ``o_first`` on the first, and
  the latency Λ measured in advances.

The bench also fails a test when any stage saturates, and the 45 degree test fails if no internal
point reaches 99% of 2^14·√2, which shows that the growth the guard bit is kept for did occur.

========== ======================================================================================
Test       Stimulus
========== ======================================================================================
random     random parts within ±2^14, back to back, direction changing on every transform
raw_gaps   full 16-bit parts with a pre-shift of 1 to 15, 30% idle cycles between points
phase45    every point at ±(2^14, 2^14) or, with a pre-shift of 1, at ±(32,767, 32,767), with
           equal signs, random signs, or signs that alternate by quarter
tone       one full-scale complex tone at a random bin, at 45 degrees or a random phase
impulse    one point at ±2^14 in each part, at position 0 or a random position
flush      flushes of 1 point, up to N/2 points, Λ − 1 and more than Λ between transforms, 10% gaps
reset      reset for three cycles with one transform in flight and a second cut in half, then a
           transform that starts in the first cycle after reset
========== ======================================================================================

Error bound. Every rounding to an integer is off by at most 1/2 in each part, so by √2/2 in
magnitude. A butterfly output carries at most the larger error of its two inputs plus its own
rounding, because it averages them. A twiddle multiply adds its own rounding and the table error,
which is at most √2·2^−16 of the point magnitude, and that magnitude is at most 2^14·√2 under the
range rule. Summed over the pre-shift, the L butterflies and the ⌊(L − 1)/2⌋ multipliers, the
output error of every point is at most 4.74, 6.66, 7.36 and 14.52 LSB in magnitude for N = 16, 32,
64 and 2,048.

For the random tests, the RMS error of each part is also checked. Each rounding has a mean square
of at most 1/4, and a multiplier, with its table error, at most 1. A rounding before the last k
stages reaches the output with its mean square divided by 2^k. If the roundings are uncorrelated,
the RMS error is at most 0.86, 1.06, 0.90 and 1.08 LSB for the four sizes. The bound assumes random
data, so it is not applied to the structured tests.

The results below are from the last run of ``make test-fft``. Every transform of every test was
also bit-exact against the model.

====== ============ ============== ============== ================
N      Test         Largest error  RMS error      Internal peak
====== ============ ============== ============== ================
16     random       1.26           0.44           16,365
16     phase45      0.99                          23,170
32     random       1.54           0.45           16,368
32     phase45      1.48                          23,170
64     random       1.56           0.47           16,376
64     phase45      1.51                          23,170
2,048  random       1.93           0.49           16,446
2,048  raw_gaps     1.84           0.33           8,190
2,048  phase45      1.89                          23,170
2,048  tone         1.07                          16,385
2,048  flush        2.00           0.49           16,384
====== ============ ============== ============== ================

``make test-fft-macros`` runs the same bench with the RAM wrappers built from the IHP SRAM
simulation models (``MRL_SRAM_MACROS`` and ``FUNCTIONAL``). It builds more slowly, so it is not
part of ``make test``.
