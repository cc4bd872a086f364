xt_wipe
=======

xt_wipe removes the Doppler of one bin from the stored capture. It reads
``2N`` consecutive positions of one channel and phase of the capture,
rotates every sample by the bin's carrier NCO and streams them into the
engine as an X frame of ``2N`` points at two points per cycle. With a fold
factor ``P`` above 1 a channel holds ``(P+1)*N`` positions per phase and
each of its ``P`` overlapping windows is its own X frame. The same reader
gives the excision frames, which run across the two channels of a phase.
After a detection candidate the verifier uses the same NCO and rotator
through the verify port, which streams the whole capture in natural sample
order.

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
   * - ``s_prep_valid``, ``s_prep_ready``
     - in/out
     - 1
     - Descriptor handover of the next X frame
   * - ``s_prep_desc``
     - in
     - 128
     - Frame descriptor (kind X or E)
   * - ``cfg_log2p``
     - in
     - 2
     - ``log2 P`` of the job, 0 to 2, taken with the descriptor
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
     - Drop the held frame, the frame in flight and a verify stream
   * - ``m_fr_valid``, ``m_fr_first``, ``m_fr_last``
     - out
     - 1
     - Frame output beat marks
   * - ``m_fr_data0``, ``m_fr_data1``
     - out
     - 32
     - Points ``n`` and ``n + N``, ``[31:16]`` I, ``[15:0]`` Q
   * - ``m_fr_desc``
     - out
     - 128
     - Descriptor, held from the first to the last beat
   * - ``m_fr_exp``
     - out
     - 8
     - Frame exponent, -11 on every beat
   * - ``m_mem_req``
     - out
     - 2
     - Read requests of memory channels 1 and 2
   * - ``m_mem_addr``
     - out
     - 34
     - Channel 1 address at ``[16:0]``, channel 2 at ``[33:17]``
   * - ``s_mem_rdata``
     - in
     - 64
     - Channel 1 data at ``[31:0]``, channel 2 at ``[63:32]``, three cycles
       after the request
   * - ``s_vcmd_valid``, ``s_vcmd_ready``
     - in/out
     - 1
     - Verify command handshake
   * - ``s_vcmd_fcw``
     - in
     - 32
     - Carrier NCO word of the verify stream
   * - ``s_vcmd_log2n``, ``s_vcmd_log2k``, ``s_vcmd_log2p``
     - in
     - 4, 2, 2
     - Capture size of the verify stream
   * - ``m_vs_valid``, ``m_vs_first``, ``m_vs_last``
     - out
     - 1
     - Verify stream beat marks
   * - ``m_vs_data0``, ``m_vs_data1``
     - out
     - 32
     - Samples ``index`` and ``index + 1``, ``[31:16]`` I, ``[15:0]`` Q
   * - ``m_vs_index``
     - out
     - 16
     - Capture sample index of ``m_vs_data0``

Every output is zero when its ``valid`` is low. xt_wipe does not use the job
bus or the code configuration.

Search frames
-------------

A frame is handed over on ``s_prep_*`` and held in one holding register,
which also takes ``cfg_log2p`` in the cycle of the handover.
``s_prep_ready`` is high while that register is empty. Preparation takes four
cycles, so ``prep_done`` rises in the fifth cycle after the handover. The held frame
starts when you pulse ``go``, which also empties the holding register, so the
next frame can be prepared while the current one streams. The first beat of
the frame leaves exactly 16 cycles after ``go`` (``go`` in cycle 0,
``m_fr_first`` in cycle 16) and the frame lasts ``N`` cycles with no gap.
Pulses of ``go`` at least ``N`` cycles apart give back-to-back frames. These
figures are the same for every ``P``.

The capture holds ``2*(P+1)`` blocks of ``N`` positions per phase, ``P+1``
of channel 1 and then ``P+1`` of channel 2 (interface specification, section
"Capture layout"). This page numbers them ``g = c*(P+1) + b`` from 0 to
``2P+1`` for channel ``c`` and block ``b``. A frame reads two consecutive
blocks, ``g0`` and ``g0 + 1``, of phase ``i = desc.phase``, with
``N = 2^desc.log2n`` and ``K = 2^desc.log2k``. Beat ``n`` (``n`` from 0 to
``N-1``) carries position ``n`` of block ``g0`` on ``m_fr_data0`` and
position ``n`` of block ``g0 + 1`` on ``m_fr_data1``. The first block is
read through channel 1 and the second through channel 2, each from the lane
and address of its block::

    lane    = b & 1
    address = c*0x1000 + (b >> 1)*(N*K/4) + i*(N/4) + n/4,   byte n mod 4

The two blocks are always in different banks, because consecutive blocks of
a channel are in different lanes and the two channels in different banks. A
word is read once every four beats, in the cycle of beat ``n`` with
``n mod 4 = 0``. The blocks are taken at the frame's first beat, so a
``go`` for the next frame may arrive before the last read of the current
one.

.. list-table::
   :header-rows: 1

   * - Frame
     - Descriptor
     - First block ``g0``
   * - X frame, channel ``c``, window ``p`` (0 to ``P-1``)
     - kind ``XT_KIND_X``, ``desc.chan = c``, ``XT_DESC_WINDOW = p``
     - ``c*(P+1) + p``
   * - Excision frame ``f`` (0 to ``2P``)
     - kind ``XT_KIND_E``, ``XT_DESC_FRAME = f``
     - ``f``

An X frame therefore reads positions ``pN`` to ``pN + 2N - 1`` of its
channel. An excision frame reads the phase's ``2*(P+1)*N`` samples, channel 1
followed by channel 2, from sample ``f*N``, so the ``2P+1`` frames of a
phase start at ``0, N, ..., 2PN``. At ``P = 1`` an X frame of channel ``c``
reads blocks ``2c`` and ``2c+1`` from lanes 0 and 1, and excision frame 1
reads the second block of channel 1 from lane 1 through channel 1 and the
first block of channel 2 from lane 0 through channel 2, as in earlier
releases. The weighting of an excision frame is applied after the wipe (see
the xt_excise page).

``m_fr_desc`` carries ``s_prep_desc`` unchanged.

Carrier NCO
-----------

Position ``n`` of block ``g`` is the phase's sample ``q = g*N + n``, which is
capture sample ``s = q*K + i``, the capture time ``(c*(P+1)*N + m)*K + i``
of the interface specification. Its NCO phase is the 32-bit word::

    phase(s) = (s * fcw) mod 2^32          fcw = desc.fcw

so the carrier is continuous from the capture start across windows and
channels. The rule is the same for an excision frame, but its descriptor
carries no Doppler (``fcw = 0``), so its samples are rotated at phase 0.

The start phases are built during preparation with no multiplier. With
``h = (N*K*fcw) mod 2^32``, a shift of ``fcw``, the block term ``g0*h`` is
written as a term from ``0, h, 2h, 4h, 8h`` plus or minus a term from
``0, h, 2h`` (``g0`` is at most 8), for example ``7h = 8h - h``. The
preparation cycles are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - Shifts of ``fcw``, the blocks of the frame and the two terms of ``g0*h``
   * - 2
     - ``i*fcw`` and ``g0*h``, one 32-bit addition each, and the two word
       addresses
   * - 3
     - Lane 0 start ``phase(g0*N*K + i)``, one 32-bit addition
   * - 4
     - Lane 1 start ``phase((g0+1)*N*K + i)``, one 32-bit addition

Both lanes advance by ``(K * fcw) mod 2^32`` per beat.

Rotator
-------

A capture byte holds a sample as ``{Q[3:0], I[3:0]}``, each two's complement.
The rotator multiplies it by ``exp(-j*2*pi*phase/2^32)`` using a quarter-wave
table of 256 entries of 15 bits::

    T[n] = floor(32767 * sin(2*pi*(n + 0.5)/1024) + 0.5)      n = 0..255

The table is generated by ``rtl/wipe/gen_sine_table.py`` into
``rtl/wipe/xt_wipe_sine.v``. The top ten phase bits ``p = phase[31:22]`` are
split into the quadrant ``q = p[9:8]`` and the index ``n = p[7:0]``, and the
cosine and sine of the angle ``2*pi*(p + 0.5)/1024`` are:

.. list-table::
   :header-rows: 1

   * - ``q``
     - cos
     - sin
   * - 0
     - ``T[255-n]``
     - ``T[n]``
   * - 1
     - ``-T[n]``
     - ``T[255-n]``
   * - 2
     - ``-T[255-n]``
     - ``-T[n]``
   * - 3
     - ``T[n]``
     - ``-T[255-n]``

Truncating the phase and taking the table at the midpoint of each step keeps
the phase error at most ``pi/1024`` rad with no bias. The rotated sample is,
exactly::

    yI = I*cos + Q*sin
    yQ = Q*cos - I*sin
    data I = floor(yI/16 + 1/2)           arithmetic shift, round half up
    data Q = floor(yQ/16 + 1/2)

The result always fits 16 bits, even for a component of -8. The frame value
is ``data * 2^-11`` with the exponent ``m_fr_exp = -11`` (the table amplitude
32767 stands for ``2^15``). Against the exact rotation ``x*exp(-j*2*pi*phase/2^32)``
of the 4-bit sample ``x``, each component of ``data * 2^-11`` is within
``0.0035*|x| + 0.0006`` (phase and table error plus the output rounding), so
within 0.04 for every sample the ingress writes.

The multiply takes two pipeline stages (products, then sums) and the
rounding a third.

Verify mode
-----------

A verify command is accepted when ``s_vcmd_valid`` and ``s_vcmd_ready`` are
both high, and it takes ``s_vcmd_log2n``, ``s_vcmd_log2k`` and
``s_vcmd_log2p`` with it. ``s_vcmd_ready`` is high when no verify stream
runs, no search frame is being read and ``go`` is low. While a verify stream
runs, ``prep_done`` stays low, so no search frame can start.

The stream carries all ``2*(P+1)*N*K`` capture samples in natural order,
channel 1 and then channel 2, two per cycle, for ``(P+1)*N*K`` cycles with
no gap. Beat ``u`` carries samples ``2u`` (``m_vs_data0``) and ``2u + 1``
(``m_vs_data1``) with ``m_vs_index = 2u``, so the index is the capture time
of ``m_vs_data0`` and its sub-blocks of ``N*K`` samples start at the
multiples of ``N*K``. Channel 2 starts at index ``(P+1)*N*K``. The largest
index is ``2*(P+1)*N*K - 2``, at most 65,534. The NCO phase of sample ``s``
is ``(s * s_vcmd_fcw) mod 2^32``, and the rotator and scale are those of the
search frames (the value is ``data * 2^-11``). The first beat leaves
``K + 10`` cycles after the cycle of acceptance.

The capture is read in groups of ``4K`` samples, which lie in ``K`` words at
the same offset of the ``K`` phases of one block. The ``K`` words of a
group are read in ``K`` consecutive cycles, one word per cycle, through
channel 1 when the words are in lane 0 and through channel 2 when they are in
lane 1, so two reads never meet in one bank. The groups run through the
block, then through the blocks ``0`` to ``P`` of channel 1 and then of
channel 2.

Flush
-----

``flush`` empties the holding register, stops the frame being read, stops a
verify stream and clears every valid in the pipeline, so nothing more leaves
on ``m_fr_*`` or ``m_vs_*`` until the next ``go`` or command. A frame or
stream cut by ``flush`` has no last beat.

Assertions
----------

The bound checker (``dv/sva/xt_wipe_sva.sv``) checks that ``go`` comes only
while ``prep_done``, that descriptors are handed over as the xt_seq page
states (section "Descriptor handover"), that frames and verify streams are
contiguous and of the stated length, that a verify read of lane 0 uses
channel 1 and one of lane 1 channel 2, that the two reads of a frame beat are
in different banks, that every request lies in the capture region, and that
outputs are zero when not valid.
