FFT
===

``mrl_fft`` computes a forward or inverse discrete Fourier transform of N = 2^L complex points,
streamed in one point per advance and streamed out in bit-reversed order. Every stage halves its
outputs, so the result is the transform divided by N, with a block exponent that grows by L. The
acquisition engine uses two instances with L = 11. This section gives the port behaviour and the
arithmetic bit-exactly, so that you can predict every output word.

Parameters and ports
--------------------

=============== ======= ============================================================================
Parameter       Default Description
=============== ======= ============================================================================
``LOG2_POINTS`` 11      L, from 3 to 11. The transform has N = 2^L points.
``DATA_W``      16      Width of each real and imaginary part. The arithmetic below is for 16.
=============== ======= ============================================================================

=============== ===== ======= ====================================================================
Port            Dir   Width   Description
=============== ===== ======= ====================================================================
``i_valid``     in    1       One input point in this cycle
``i_first``     in    1       With ``i_valid``, the point is point 0 of a transform
``i_inverse``   in    1       Direction, sampled with ``i_first`` (1 = inverse)
``i_shift``     in    4       Pre-shift σ, sampled with ``i_first``
``i_re``        in    16      Real part, two's complement
``i_im``        in    16      Imaginary part, two's complement
``i_flush``     in    1       Advance the pipeline without an input point
``o_valid``     out   1       One output point in this cycle
``o_first``     out   1       With ``o_valid``, the first output point of a transform
``o_index``     out   L       Frequency index of the output point (time index for an inverse),
                              held until the next output point
``o_re``        out   16      Real part of the output point, held until the next output point
``o_im``        out   16      Imaginary part of the output point, held until the next output point
=============== ===== ======= ====================================================================

Streaming
---------

A cycle with ``i_valid`` or ``i_flush`` high is an advance, and the whole pipeline moves by one
point on every advance and holds otherwise. You present a transform as N points with ``i_valid``,
in time order for a forward transform and in frequency order for an inverse, the first with
``i_first``. Idle cycles may fall anywhere between points. The next transform may start in the
cycle after the last point of the previous one, and each transform may have its own direction and
pre-shift. The following rules are checked by assertions.

* ``i_first`` comes only on point 0, and every transform has exactly N points.
* ``i_inverse`` and ``i_shift`` hold their values on every point of a transform.
* ``i_flush`` is high only between transforms, never with ``i_valid``.
* After the pre-shift, every part of every point lies in −2^14 to +2^14.

If ``i_valid`` and ``i_flush`` are both high, the point is taken and the flush is ignored. The
outputs are not defined after any other break of these rules.

Output points appear only on advances. Output point k (0 to N − 1, in output order) of a transform
is presented with ``o_valid`` in the cycle after the advance that comes Λ + k advances after the
advance of its point 0, with

  Λ = N + L + 4·⌊(L − 1)/2⌋,

which is 24, 45, 78 and 2,079 for N = 16, 32, 64 and 2,048. With an advance in every cycle,
``o_first`` therefore follows ``i_first`` by Λ + 1 cycles. To drain the last transform, you give
Λ advances after its last point, either as flushes or as points of the next transform. ``o_re``,
``o_im`` and ``o_index`` change only in a cycle with ``o_valid`` and hold their values through idle
cycles and flushes until the next output point. Their values before the first output point after
reset are not defined. Output point k carries ``o_index`` = bitrev_L(k), the L-bit reversal of k.

While ``i_rst_n`` is low, every point in flight is discarded and ``o_valid`` stays low. A transform
may start in the first cycle after ``i_rst_n`` returns high. Outputs of transforms that were
started before the reset never appear.

Arithmetic
----------

All values are integers. R(v/2^m) denotes v/2^m rounded to the nearest integer with ties to even,
which is ⌊(v + 2^(m−1) − 1 + v_m)/2^m⌋ with v_m bit m of v in two's complement. A transform holds
N points x[p] in stream order p = 0 to N − 1, where p is the position in the order of arrival.

Pre-shift. Each part of input point p becomes x[p] = R(v/2^σ), or v itself when σ = 0.

Stages. Stages s = 0 to L − 1 follow in order, each with D = 2^(L − 1 − s).

1. Rotation, odd s only. Every point with ⌊p/D⌋ mod 4 = 3 is multiplied by −j for a forward
   transform, (re, im) becomes (im, −re), or by +j for an inverse transform, (re, im) becomes
   (−im, re).
2. Butterfly. For every p with ⌊p/D⌋ even, with a = x[p] and b = x[p + D], the new values are
   x[p] = R((a + b)/2) and x[p + D] = R((a − b)/2), for each part separately.
3. Twiddle, odd s with s ≤ L − 2 only. With G = 2^(L − s + 1), point p has quarter
   q = ⌊(p mod G)/(G/4)⌋, offset n = p mod (G/4) and exponent e = n·r(q)·2048/G, where r(0), r(1),
   r(2), r(3) = 0, 2, 1, 3. The point is multiplied by the twiddle as shown below.

There are ⌊(L − 1)/2⌋ twiddle steps, 5 for L = 11. The twiddle values come from one table for
2,048 points, used for every size:

  c(e) = ⌊2^15·cos(2πe/2048) + 1/2⌋, s(e) = ⌊2^15·sin(2πe/2048) + 1/2⌋, e = 0 to 2,047.

A twiddle step of group G holds only the first octant of its own angles (e = 0 to 256 in steps of
2,048/G), and the rest follows by symmetry with the same values as the formula. For example,
c(0) = 32,768 and s(0) = 0, c(1) = 32,768 and s(1) = 101, c(256) = s(256) = 23,170, and c(512) = 0
and s(512) = 32,768. With s' = s(e) for a forward and s' = −s(e) for an inverse transform, a point
(a, b) becomes

* re = ⌊(a·c(e) + b·s' + 2^14)/2^15⌋,
* im = ⌊(b·c(e) − a·s' + 2^14)/2^15⌋,

which is (a + jb)·(c − js') rounded half up. A result outside the 16-bit range is limited to
−32,768 or +32,767, and a negation of −32,768 in a rotation gives +32,767. Neither can happen when
the inputs keep the range rule above, because the magnitude of every point stays within about
2^14·√2.

Output. After the last stage, x[p] is output point p, and its frequency index is bitrev_L(p).

Scaling and block exponent
--------------------------

Up to the rounding, the output of a forward transform is

  y[k] = 2^(−σ−L)·Σ v[n]·e^(−2πjnk/N),

and the output of an inverse transform is the same with e^(+2πjnk/N). If the input words stand
for v·2^E, the output words stand for y·2^(E + σ + L) of the unscaled sum, so the block exponent
of the output is E + σ + L, the same in both directions. For an inverse transform this makes y
equal to the inverse DFT with its 1/N factor, divided by 2^σ.

The pre-shift must bring the largest part of the block to 2^14 or less. One bit is kept as a guard
because the twiddle of a 45 degree angle turns a point with both parts at 2^14 into one part of
2^14·√2. If m is the largest magnitude of any part in the block, the smallest σ with m < 2^(14+σ) meets
the range rule.
