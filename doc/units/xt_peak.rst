xt_peak
=======

xt_peak watches the engine output and, for every Y frame (fused product,
``desc.kind`` = 2), finds the largest value of ``|y|^2`` in the frame, the
largest value outside an exclusion window around it, and the frame's sum of
``|y|^2``. It then tests each of the two peaks against the job's peak-to-mean
threshold and emits one result. Frames of any other kind are ignored.

The result does not depend on the order in which the points of a frame
arrive. The engine delivers them in bit-reversed order, but any permutation
of the ``2N`` points gives the same result.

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
     - Clock and synchronous active-low reset
   * - ``flush``
     - in
     - 1
     - Drop the frame being received and any result not yet emitted
   * - ``job``
     - in
     - 352
     - Active job; ``JOB_EXCL`` and ``JOB_PEAK_THR`` are sampled with the
       first beat of each frame
   * - ``s_eng_valid``, ``s_eng_first``, ``s_eng_last``
     - in
     - 1
     - Engine output beat
   * - ``s_eng_data0``, ``s_eng_data1``
     - in
     - 32
     - Points ``k`` and ``k + N``, ``[31:16]`` real, ``[15:0]`` imaginary
   * - ``s_eng_index``
     - in
     - 13
     - ``k``, from 0 to ``N - 1``
   * - ``s_eng_desc``
     - in
     - 128
     - Frame descriptor, sampled with ``s_eng_first``
   * - ``s_eng_exp``
     - in
     - 8
     - Frame exponent, sampled with ``s_eng_first``
   * - ``m_pk_valid``
     - out
     - 1
     - One-cycle pulse per Y frame
   * - ``m_pk_desc``
     - out
     - 128
     - Descriptor of the frame
   * - ``m_pk_pos0``, ``m_pk_val0``, ``m_pk_pass0``
     - out
     - 14, 33, 1
     - Position, ``|y|^2`` and threshold result of the largest point
   * - ``m_pk_pos1``, ``m_pk_val1``, ``m_pk_pass1``
     - out
     - 14, 33, 1
     - The same for the second peak
   * - ``m_pk_sum``
     - out
     - 48
     - Sum of ``|y|^2`` over the ``2N`` points of the frame
   * - ``m_pk_exp``
     - out
     - 8
     - Frame exponent

The result outputs hold their values until the next ``m_pk_valid``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``LOG2N_MAX``
     - ``XT_LOG2N_MAX`` (13)
     - Longest frame as ``log2N``, from 10 up, which sets the widths of the
       beat count, the positions and the block offsets
   * - ``LOG2_BLOCKS``
     - 7
     - Blocks of the exclusion window per frame as a log2, 6 or 7, which
       sets the depth of the block tables and the length of the scan

xt_top uses the defaults, and the rest of this document describes them. A
reduced build for layout sets ``LOG2N_MAX`` = 10 and ``LOG2_BLOCKS`` = 6, so
it takes frames of ``N`` = 1,024 only and rounds the window to 64 blocks of
32 points. The block tables hold most of the cells, and a shorter frame
narrows only the offset of each entry, so it is the block count that halves
them. With ``2^LOG2_BLOCKS`` blocks you read ``128`` below as that count and
``b`` as ``log2N + 1 - LOG2_BLOCKS``, and the result follows
``10 + 2^LOG2_BLOCKS`` cycles after the last beat (74 in the reduced build).
The ports keep their widths. Index bits above ``LOG2N_MAX`` are ignored and
position bits above it are zero, and a frame longer than ``2^LOG2N_MAX`` is
not supported.

Power and position
------------------

Point ``k`` of lane 0 has position ``k`` and point ``k`` of lane 1 has
position ``k + N``, so positions run from 0 to ``2N - 1``. The power of a
point with components ``re`` and ``im`` (16-bit two's complement) is
``v = re*re + im*im``, an unsigned 33-bit value computed exactly. The frame
exponent applies to every point alike, so the true power is
``v * 4^exp``. ``m_pk_val0``, ``m_pk_val1`` and ``m_pk_sum`` are mantissas
and never include the exponent.

Points are ranked by the pair ``(v, -position)``, so of two points with equal
power the one with the lower position ranks higher. This total order is what
makes the result independent of the arrival order.

The first peak
--------------

The first peak is the highest-ranked point of the frame. ``m_pk_pos0`` is its
position and ``m_pk_val0`` its power.

Exclusion window and the second peak
------------------------------------

The positions are divided into 128 aligned blocks of ``B = 2N/128``
points (``B = 2^b`` with ``b = log2N - 6``, so ``B`` is 16 at ``N`` = 1,024,
64 at 4,096 and 128 at 8,192). Block ``i`` holds positions ``i*B`` to
``i*B + B - 1``. Lane 0 holds blocks 0 to 63 and lane 1 blocks 64 to 127.

The exclusion window is the circular range of ``2E + 1`` positions
centred on the first peak, with ``E`` = ``JOB_EXCL``, rounded outward to
whole blocks. With ``p0`` the first peak's position, you compute::

    lo   = floor((p0 - E) / B)          (integer floor, may be negative)
    hi   = floor((p0 + E) / B)          (may be 128 or more)
    span = hi - lo

Block ``i`` is excluded when ``span >= 127`` or when
``(i - lo) mod 128 <= span``. The second peak is the highest-ranked point
that lies in a block that is not excluded. When every block is excluded
there is no second peak, and ``m_pk_pos1`` = 0, ``m_pk_val1`` = 0 and
``m_pk_pass1`` = 0.

The rounding to blocks is what allows an exact result at two points per
cycle in any order. Each block keeps its highest-ranked point as the frame
streams in, which is a read-modify-write of one block register per lane per
cycle. Because the window is made of whole blocks, the second peak is the
best of the kept block maxima outside the window, so no point value has to be
kept once its block maximum is known. Note that with ``E = 0`` the whole
block of the first peak is excluded. The second peak of a clean signal lies
``N`` positions away, in the other lane, which is outside the window for
every ``E`` up to ``N - B - 1``.

Threshold test
--------------

With ``T`` = ``JOB_PEAK_THR`` (unsigned, 8 fraction bits) and ``S`` the
frame's sum of ``|y|^2``, a peak of power ``v`` passes when::

    v * 2^(log2N + 9) >= T * S

which is ``2N * v >= (T / 256) * S`` computed exactly on 64 bits, without
rounding. With ``T = 0`` every kept peak passes, including a peak of power
zero. A missing second peak never passes. ``log2N`` is ``desc.log2n`` of the
frame.

Timing
------

A frame may follow the previous one with no gap. Two tables of block maxima
are used in turn, one being filled by the arriving frame while the other is
scanned for the second peak of the previous frame. ``m_pk_valid`` is
asserted 138 cycles after the clock edge at which the frame's last beat is
taken, always before the next frame's result. A frame of ``N`` from 1,024 to 8,192 is supported
(``desc.log2n`` 10 to 13). A frame shorter than its ``N`` implies, or a
``flush`` in the middle of it, produces no result. A ``flush`` at any edge
from the one that takes the last beat up to the one that asserts
``m_pk_valid`` drops that frame's result as well, and the next frame may
start in the cycle after the ``flush``.

Resources
---------

The design holds two tables of 128 block maxima (33-bit power, 7-bit offset
in the block and a valid bit), 10,496 flip-flops in all, because each table
is read and written in the same cycle by both lanes. Each table is kept as
two arrays of 64 entries, one per frame parity, so that no array exceeds
4,096 bits. It uses two 16x16 multipliers per lane, pipelined over two
stages, and a 16x48 product for the threshold, formed by shift and add over
32 cycles once per frame (each step adds the low 24 bits in one cycle and the
high 24 bits with the carry in the next). The product runs during the block
scan, so it does not add to the result latency.

The sum of the two squares, the sum of the lane pair and the frame sum are
plain adds, each with registered operands and a stage of its own
(``syn/README.rst`` gives their timing).

Verification
------------

The testbench in ``dv/unit/peak`` streams frames in bit-reversed, natural,
reversed and random order and compares every result with the model in its
generator (``gen.py``), which computes the peaks, the block-rounded window,
the sum and the threshold test directly from the definitions above. Each
test runs at the full size and again at the reduced size of the layout
(``dv/unit/peak_small``).

.. list-table::
   :header-rows: 1

   * - Mode
     - Frames
   * - ``random``
     - Noise at three levels, with or without a strong peak pair, and some X
       frames that must give no result
   * - ``adversarial``
     - Strong points just inside and just outside the window, across the
       frame wrap and at the block edges
   * - ``threshold``, ``boundary``
     - A peak at, one below and one above the exact threshold product
   * - ``ties``
     - Flat frames and equal powers, which the position must order
   * - ``flush``
     - A ``flush`` in the cycle in which the last beat is in stage 0 to 5
       (stage 3 in four frames of twelve), mostly with the next frame
       starting in the following cycle, and kept frames in between that
       must give their results
