xt_xmul and xt_specwr
=====================

Two units sit around the engine output. xt_specwr writes every X, H and
excision frame (``XT_KIND_E``, forward spectra and inverse time frames) that
leaves the engine into the shared memory, at ``wbase`` plus the output
index in both lanes. xt_xmul builds the Y
frames. It fuses the ``K*P`` spectra of one channel (``K`` phases, and
``P`` windows when the job folds its input), multiplies the sum by the
conjugate of the replica spectrum and streams the product into the engine,
which runs it as an inverse transform. xt_xmul also watches the
engine output and keeps the exponent and the largest component of every
spectrum written, because it needs both to scale the product.

xt_specwr
---------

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
   * - ``flush``
     - in
     - 1
     - Drop the rest of the frame being written
   * - ``s_eng_valid``, ``s_eng_first``, ``s_eng_last``
     - in
     - 1
     - Engine output beat marks
   * - ``s_eng_data0``, ``s_eng_data1``
     - in
     - 32
     - Points ``k`` and ``k + N``
   * - ``s_eng_index``
     - in
     - 13
     - Point ``k`` of ``s_eng_data0``
   * - ``s_eng_desc``
     - in
     - 128
     - Descriptor, taken with ``s_eng_first``
   * - ``m_mem_req``, ``m_mem_we``
     - out
     - 2
     - Channels 3 (bit 0) and 4 (bit 1)
   * - ``m_mem_addr``
     - out
     - 34
     - Channel 3 at ``[16:0]``, channel 4 at ``[33:17]``
   * - ``m_mem_wdata``
     - out
     - 64
     - Channel 3 at ``[31:0]``, channel 4 at ``[63:32]``
   * - ``m_done_valid``
     - out
     - 1
     - The frame's last words have been requested
   * - ``m_done_desc``
     - out
     - 128
     - Descriptor of that frame, zero when ``m_done_valid`` is low

The kind is taken from the descriptor on the first beat. For an X or H frame
each beat writes ``s_eng_data0`` to lane 0 at lane word address
``desc.wbase + k`` through channel 3 and ``s_eng_data1`` to lane 1 at the
same address through channel 4 (``k`` = ``s_eng_index``, the sum taken modulo
``2^16``). Both writes are requested in the cycle after the beat, so the done
pulse comes two cycles after the last beat. Y frames
write nothing and give no done pulse. ``m_done_valid`` pulses in the cycle
after the request of the frame's last writes. A read of that frame requested
in or after that cycle returns the new data, because the memory serves the
requests of every channel in order with the same pipeline. ``flush``
suppresses every further write and the done pulse of the frame being
written.

xt_xmul ports
-------------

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
   * - ``s_prep_valid``, ``s_prep_ready``
     - in/out
     - 1
     - Descriptor handover of the next Y frame
   * - ``s_prep_desc``
     - in
     - 128
     - Frame descriptor (kind Y)
   * - ``prep_done``
     - out
     - 1
     - The held frame is prepared and may start
   * - ``go``
     - in
     - 1
     - Start the held frame, only while ``prep_done``
   * - ``flush``
     - in
     - 1
     - Drop the held frame and the frame in flight
   * - ``cfg_log2p``
     - in
     - 2
     - ``log2 P`` of the job, taken with each descriptor handover
   * - ``s_eng_valid``, ``s_eng_first``, ``s_eng_last``
     - in
     - 1
     - Engine output beat marks
   * - ``s_eng_desc``
     - in
     - 128
     - Descriptor, taken with ``s_eng_first``
   * - ``s_eng_exp``
     - in
     - 8
     - Frame exponent, taken with ``s_eng_last``
   * - ``s_eng_max``
     - in
     - 16
     - Largest component magnitude, taken with ``s_eng_last``
   * - ``m_mem_req``
     - out
     - 10
     - Read requests of channels 5 to 14 (bit ``j`` is channel ``5 + j``)
   * - ``m_mem_addr``
     - out
     - 170
     - Channel ``5 + j`` at ``[17j+16:17j]``
   * - ``s_mem_rdata``
     - in
     - 320
     - Channel ``5 + j`` at ``[32j+31:32j]``, three cycles after the request
   * - ``m_fr_valid``, ``m_fr_first``, ``m_fr_last``
     - out
     - 1
     - Frame output beat marks
   * - ``m_fr_data0``, ``m_fr_data1``
     - out
     - 32
     - Points ``t`` and ``t + N``, ``[31:16]`` I, ``[15:0]`` Q
   * - ``m_fr_desc``
     - out
     - 128
     - Descriptor, held from the first to the last beat
   * - ``m_fr_exp``
     - out
     - 8
     - Product exponent, every beat

Every frame output is zero when ``m_fr_valid`` is low, and the address of a
memory channel is zero while its request is low. xt_xmul does not use
the job bus or the code configuration. Of the job it needs only ``P``,
which the sequencer holds on ``cfg_log2p`` from the job's activation.

Spectrum records
----------------

xt_xmul keeps one record per bank number ``b`` = ``wbase[15:12]`` (16
records, cleared to zero by reset). At the last beat of every X or H frame on
the engine output it writes the frame's ``s_eng_exp`` and ``s_eng_max`` into
the record of its ``wbase[15:12]``, taking kind and ``wbase`` from the
descriptor of the first beat. The record is visible from the next cycle, so a
``go`` in or after the cycle of the matching ``m_done_valid`` of xt_specwr
sees it. Y frames leave the records unchanged. The records are read at
``go``, not at preparation, so you may prepare a Y frame before its inputs
have been computed.

Y frames
--------

Preparation takes two cycles, so ``prep_done`` rises in the third cycle
after the handover. The first beat leaves
exactly 16 cycles after ``go`` and the frame lasts ``N`` cycles, as for every
frame source. ``m_fr_desc`` carries the descriptor unchanged (the sequencer
sets ``inverse``).

A Y descriptor names the channel ``c``, ``log2n``, ``log2k`` and ``hbase``,
and ``cfg_log2p`` gives ``P``. The frame fuses the terms ``u = p*K + i``
(``u < K*P``) of window ``p`` and phase ``i``. At ``P = 1`` the term is the
phase and its spectrum base is::

    X(c, i) = 0x2000 + i*(0x8000 >> log2k) + c*(0x4000 >> log2k)

At ``P`` of 2 and 4 the spectra are packed at ``B = max(N, 4096)`` lane
words, so every term of a channel lies in a bank of its own::

    X(c, u) = 0x2000 + (c*K*P + u)*B

Beat ``t`` reads lane word address ``X(c, u) + t`` of lane ``l`` through
channel ``5 + 2u + l``, and ``hbase + t`` of lane ``l`` through channel
``13 + l``, every read in the same cycle. Lane 0 gives point ``t`` and lane 1
point ``t + N``. Channels of terms ``u >= K*P`` are never requested. A job
has ``K*P`` of at most 4 and ``N*K*P`` of at most 16,384, so the packed
spectra end at or below lane word 0xA000.

Arithmetic
----------

Every operation below is exact integer arithmetic, and every component is
handled alone. ``X_i`` is a 16-bit component of term ``i`` with record
exponent ``e_i`` and record maximum ``m_i`` (record of bank
``X(c, i)[15:12]``), and ``H`` is a component of the replica with ``e_h``
and ``m_h`` (record of bank ``hbase[15:12]``). The rounding shift used
throughout is::

    rnd(v, a) = v                               a = 0
    rnd(v, a) = floor(v / 2^a + 1/2)            a > 0

which is an arithmetic right shift by ``a`` after adding ``2^(a-1)``.

Alignment and fusion::

    E   = max over i < KP of e_i                signed
    a_i = min(E - e_i, 16)
    X'_i = rnd(X_i, a_i)                        fits 16 bits
    Z   = sum over i < KP of X'_i               18 bits, value Z * 2^E

Conjugate product of ``Z = Zr + j*Zi`` and ``H = Hr + j*Hi``::

    Pr = Zr*Hr + Zi*Hi                          35 bits
    Pi = Zi*Hr - Zr*Hi

Shift rule. ``bits(v)`` is the number of bits of the unsigned ``v`` (0 for
0, 1 for 1, 16 for 32768)::

    r_i = rnd(m_i, a_i)
    bZ  = bits(sum over i < KP of r_i)
    bH  = bits(m_h)
    sh  = max(0, bZ + bH - 14)

Output::

    data = rnd(P, sh)                           each component
    exp  = (E + e_h + sh) mod 2^8               signed

Because ``|Zr|`` and ``|Zi|`` are at most the sum of the ``r_i`` and ``|Hr|``,
``|Hi|`` at most ``m_h``, ``|P|`` is below ``2^(bZ+bH+1)`` with margin, and
``rnd(P, sh)`` lies in -32767 to 32767 for every input. When ``sh`` is
above zero the bound ``2*(sum of r_i)*m_h/2^sh`` is at least a quarter of
full scale. The frame value is ``data * 2^exp``. The records must hold true maxima of the stored spectra,
as the engine's ``m_eng_max`` does. Windows and phases are terms of the same
sum with one alignment, so a frame at ``P = 1`` is exactly the fusion of the
``K`` phases.

Pipeline
--------

Alignment takes two stages (shift, then round), fusion two (pairs, then the
total), the conjugate multiply two (products, then sums) and the output
rounding two. The shift rule runs beside the data from ``go`` and uses only
the records, so it is ready before the first product reaches the rounding.

Flush
-----

``flush`` empties the holding register and clears every valid in the
pipeline, so nothing more leaves on ``m_fr_*`` and no request is made until
the next ``go``. The records are kept.

Assertions
----------

The bound checkers check that ``go`` comes only while ``prep_done``, that
descriptors are handed over as the xt_seq page states (section "Descriptor
handover"), that frames are contiguous and ``N`` beats long, that xt_xmul
reads only the channels of terms below ``K*P`` and of H, each in its own lane and in the
spectra or replica region, every term of a frame in a bank of its own, that the product never leaves -32767 to 32767,
and that xt_specwr writes only in its own lanes, in the spectra or replica
region.

Sharing the product channels
----------------------------

The excision unit reads its stored spectra and time frames through product
channels 5 to 9. At the top level its requests and addresses are ORed with
those of xt_xmul, which is idle while a capture is cleaned, and both see the
read data of these channels. Each side drives zero when idle.
