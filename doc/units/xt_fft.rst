xt_fft
======

xt_fft is the streaming transform engine. It takes a frame of ``M`` complex
points at two points per cycle and returns its discrete Fourier transform at
two points per cycle, with a block exponent per frame. The size is set per
frame by the descriptor, from 256 to 16,384 points. Frames of one size can
follow each other with no gap, so the engine sustains one beat per cycle.

The engine is a radix-2 decimation-in-frequency pipeline of 14 stages with
two data paths (a multi-path delay-commutator). Stage ``p`` (1 to 14) works
on sub-transforms of ``N_p = 2^(15-p)`` points. A frame of ``M = 2^L``
points enters at stage ``15 - L`` and uses the last ``L`` stages, so smaller
sizes bypass the leading stages. Because an input beat already carries the
points ``t`` and ``t + M/2``, the entry stage needs no delay line. Every
later stage has a commutator of two delay lines of ``N_p / 2`` points each.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``LOG2_MAX``
     - 14 (``XT_FFT_LOG2_MAX``)
     - Largest transform as log2, 8 to 14
   * - ``FLOP_LINE_BITS``
     - 4,096
     - Largest delay line built from flops, in bits

xt_top uses the defaults, and the rest of this document describes them. With
a smaller ``LOG2_MAX`` the engine has ``LOG2_MAX`` stages and takes frames of
256 to ``2^LOG2_MAX`` points. Stage ``p`` then works on
``2^(LOG2_MAX+1-p)`` points, and a frame of ``2^L`` points still uses the
last ``L`` stages, so its output, latency and gaps are the same as in the
full-size engine. The stages read the same 16,384-point twiddle table with a
larger stride. A lower ``FLOP_LINE_BITS`` places more delay lines in RAM,
which saves flops in a small engine. The layout block is built with
``LOG2_MAX = 8`` and ``FLOP_LINE_BITS = 512``, because ``LOG2_MAX`` alone
does not bring the engine under the cell limit of a block.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset, active low
   * - ``s_fr_valid``, ``s_fr_first``, ``s_fr_last``
     - in
     - 1
     - Input beat marks
   * - ``s_fr_data0``, ``s_fr_data1``
     - in
     - 32
     - Points ``t`` and ``t + M/2`` of beat ``t``, real ``[31:16]``,
       imaginary ``[15:0]``
   * - ``s_fr_desc``
     - in
     - 128
     - Frame descriptor, taken with ``s_fr_first``
   * - ``s_fr_exp``
     - in
     - 8
     - Signed input exponent, taken with ``s_fr_first``
   * - ``m_eng_valid``, ``m_eng_first``, ``m_eng_last``
     - out
     - 1
     - Output beat marks
   * - ``m_eng_data0``, ``m_eng_data1``
     - out
     - 32
     - Points ``k`` and ``k + M/2`` of the transform, zero when not valid
   * - ``m_eng_index``
     - out
     - 13
     - ``k``, zero when not valid
   * - ``m_eng_desc``
     - out
     - 128
     - Input descriptor of the frame, loaded with ``m_eng_first`` and held
       until the next frame
   * - ``m_eng_exp``
     - out
     - 8
     - Signed frame exponent, loaded with ``m_eng_first`` and held
   * - ``m_eng_max``
     - out
     - 16
     - Running largest ``|component|`` of the frame's output words, equal to
       the frame's largest component on the ``m_eng_last`` beat

The engine reads ``log2n`` (``L = log2n + 1``, so ``log2n`` is 7 to 13) and
``inverse`` from the descriptor and passes the whole descriptor through.

Frames and timing
-----------------

A frame is ``M/2`` beats with no gap inside it. Output beat ``j`` (0 for the
first beat) carries ``k = bitreverse(j)`` over ``L - 1`` bits on
``m_eng_index``, ``X[k]`` on ``m_eng_data0`` and ``X[k + M/2]`` on
``m_eng_data1``. The output frame is contiguous as well.

The latency from the input ``first`` beat to the output ``first`` beat is
``M/2 + 6L - 3`` cycles.

.. list-table::
   :header-rows: 1

   * - Points ``M``
     - ``L``
     - Latency (cycles)
   * - 256
     - 8
     - 173
   * - 512
     - 9
     - 307
   * - 1,024
     - 10
     - 569
   * - 2,048
     - 11
     - 1,087
   * - 4,096
     - 12
     - 2,117
   * - 8,192
     - 13
     - 4,171
   * - 16,384
     - 14
     - 8,273

A frame of the same size as the previous one may start on the cycle after
that frame's last beat. A frame that is smaller than the previous one enters
later in the pipeline, so it must wait until the previous frame has passed
its entry stage. Between the last beat of a frame of ``M_old = 2^L_old``
points and the first beat of a smaller frame of ``M_new = 2^L_new`` points
you must leave at least ``(M_old - M_new)/2 + 6 (L_old - L_new)`` idle
cycles (8,100 cycles from 16,384 down to 256 points). A larger frame needs no
gap.

Arithmetic
----------

Every value inside the engine is a complex integer. No stage can overflow,
because the word length grows by one bit per stage (the output of stage
``p`` is ``p + 17`` bits per component), and the result is rounded to 16
bits once, at the output. The output is exactly the result of the following
procedure, which you can use as a bit-exact model.

Input. Let ``x[n]`` for ``n = 0 .. M-1`` be the input points as signed
16-bit integers, where beat ``t`` carries ``x[t]`` and ``x[t + M/2]``. For an
inverse frame the real and imaginary parts of every input point are swapped.

Twiddles. The twiddle of exponent ``g`` (0 to 8,191) of the 16,384-point
table is ``T(g) = (wr, wi)``, with ``T(0) = (32768, 0)``,
``T(4096) = (0, -32768)``, and otherwise ``wr = round(32767 cos(2 pi g /
16384))`` and ``wi = -round(32767 sin(2 pi g / 16384))``, rounded to the
nearest integer (no value falls on a tie). The exponent ``i`` of a
sub-transform of ``N`` points uses ``T(i * 16384 / N)``.

Stages. Run ``s = 1 .. L`` in place on the array ``x`` with
``h = M / 2^s``. For every block base ``b`` (a multiple of ``2h``) and
``i = 0 .. h-1``, with ``a = x[b+i]`` and ``c = x[b+i+h]``:

* ``x[b+i] = a + c``
* ``x[b+i+h] = R((a - c) * T(i * 16384 / (2h)))``

The product of ``v = (vr, vi)`` and ``(wr, wi)`` is computed exactly, and
``R`` rounds each component half up by 15 bits:

* real part ``floor((vr*wr - vi*wi + 2^14) / 2^15)``
* imaginary part ``floor((vr*wi + vi*wr + 2^14) / 2^15)``

The exponents 0 and 4,096 are therefore exact rotations by 1 and ``-j``.
After the last stage ``X[k] = x[bitreverse_L(k)]`` is the transform in
natural order.

Scaling. The bound of a frame is ``B``, the sum of ``|re| + |im|`` over the
``M`` input points (``|-32768| = 32768``). The frame shift ``e`` is the
smallest value from 0 to 16 for which ``B + M <= 32767 * 2^e``. The term
``M`` covers the growth due to rounding inside the stages. The output word
of ``X[k] = (Xr, Xi)`` is ``(floor((Xr + 2^(e-1)) / 2^e),
floor((Xi + 2^(e-1)) / 2^e))``, or ``X[k]`` itself when ``e = 0``. For an
inverse frame the two parts are swapped back. The bound guarantees that
every output component lies in -32,767 .. 32,767, so the engine never
saturates.

Exponent. ``m_eng_exp = s_fr_exp + e`` modulo 256. The value of an output
word is ``data * 2^m_eng_exp``.

Largest component. On the last beat ``m_eng_max`` is the largest absolute
value of the ``2M`` output components of the frame.

A forward frame computes ``X[k] = sum x[n] exp(-2 pi j n k / M)``. Because
swapping real and imaginary parts at both ends equals conjugation at both
ends, an inverse frame computes ``sum x[n] exp(+2 pi j n k / M)``, which is
``M`` times the inverse transform. The engine never divides by ``M``, and the
exponent carries the scale.

Error bound
-----------

Let ``Y[k]`` be the exact transform of the input (forward or inverse, as
above) in floating point, and ``D[k]`` the output word of point ``k`` taken
as a complex number. Every output of every frame satisfies

``|D[k] * 2^e - Y[k]| <= 0.75 * (2^e + M) + L * B / 16384``

where ``|.|`` is the complex magnitude. The first term covers the output
rounding, the second the rounding of the products (at most 0.71 per product
component pair, summed over the tree of nodes that feed one output), and the
last the twiddle quantization (at most ``1.71 / 32768`` per twiddle, applied
to at most ``B`` per stage).

Structure
---------

Stage ``p`` has a commutator (stages 2 to 14), a butterfly and a twiddle
multiplier (stages 1 to 12). Stage 13 rotates by ``-j`` with a multiplexer
and stage 14 has no twiddle. The twiddle of stage ``p`` at position ``i``
of its sub-transform is ``T(i * 2^(p-1))``.

Commutator. The lower path is delayed by ``N_p/2`` cycles. Then the two paths
swap while bit ``14 - p`` of the count of beats since the frame's first beat
reached the commutator is one, and the upper path is delayed by ``N_p/2``
cycles. The beat marks travel with the lower path.

Delay lines. A line of more than 4,096 bits (``FLOP_LINE_BITS``, stages 2
to 7) is a single-port RAM of half the depth and twice the width through the
RAM wrapper. The line writes two points on odd cycles of its own counter and
reads two points on even cycles, and a one-word register holds the second
point read. A shorter line is a shift register. The lines are never
reset, so the beat marks leaving a line are masked until the line has been
filled once after reset.

Twiddles. A single table of 2,049 entries holds ``round(32767 cos)`` and
``round(32767 sin)`` for the first octant of the 16,384-point circle, with
entry 0 equal to (32768, 0). Each stage reads its own copy, mirrors the
octant and rotates by ``-j`` for the second quadrant. The table is generated
by ``rtl/fft/gen_twiddles.py``.

Multiplier. The complex multiplier takes four cycles: partial products of
the data and the two bytes of the twiddle, the four products, the real and
imaginary sums, and the rounding increment.

Storage. At 16,384 points the delay lines hold 633,984 bits in RAM
(stages 2 to 7, 12 lines in 34 macros) and 13,053 bits in flops (stages 8
to 14). The pipeline registers add about 15,900 flops. The twiddle table is
65,568 bits of constant logic, and the stages that read a subset of it are
reduced by synthesis. A line shorter than a macro is rounded up to a whole
macro depth, so stages 3 and 4 leave part of their 2,048-word macros unused.

Verification
------------

The unit testbench in ``dv/unit/fft`` runs every size from 256 to 16,384
points with random, full-scale, constant, single-tone, impulse, small, zero
and inverse frames. It compares every output word, the exponent and the
largest component with a bit-exact model of the arithmetic above, checks
every output against the floating-point transform within the error bound,
and checks the output order, the index of every beat, the latency and the
absence of gaps between back-to-back frames. A further test changes the size
from frame to frame with the minimum gap. The bound checkers assert frame
contiguity, the pairing of first and last beats, zero outputs while idle,
the growth bound of every stage, the frame queue and the entry of a smaller
frame.

The testbench takes the two parameters. The tests in ``dv/unit/fft_small``
run it at the layout size (256 points, ``FLOP_LINE_BITS = 512``) and at
``LOG2_MAX = 10``, with every size up to 1,024 points, back-to-back frames
and size changes.
