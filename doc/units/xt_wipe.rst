xt_wipe
=======

xt_wipe removes the Doppler of one bin from the stored capture. It reads one
block (channel ``c``, phase ``i``) of the capture, rotates every sample by
the bin's carrier NCO and streams the block into the engine as an X frame of
``2N`` points at two points per cycle. After a detection candidate the
verifier uses the same NCO and rotator through the verify port, which streams
the whole capture in natural sample order.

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
     - Frame descriptor (kind X)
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
     - Points ``t`` and ``t + N``, ``[31:16]`` I, ``[15:0]`` Q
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
   * - ``s_vcmd_log2n``, ``s_vcmd_log2k``
     - in
     - 4, 2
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

A frame is handed over on ``s_prep_*`` and held in one holding register.
``s_prep_ready`` is high while that register is empty. Preparation takes four
cycles, so ``prep_done`` rises in the fifth cycle after the handover. The held frame
starts when you pulse ``go``, which also empties the holding register, so the
next frame can be prepared while the current one streams. The first beat of
the frame leaves exactly 16 cycles after ``go`` (``go`` in cycle 0,
``m_fr_first`` in cycle 16) and the frame lasts ``N`` cycles with no gap.
Pulses of ``go`` at least ``N`` cycles apart give back-to-back frames.

The frame reads block ``(c, i)`` with ``c`` = ``desc.chan``, ``i`` =
``desc.phase``, ``N = 2^desc.log2n`` and ``K = 2^desc.log2k``. Beat ``t``
(``t`` from 0 to ``N-1``) carries block position ``t`` on lane 0
(``m_fr_data0``) and block position ``t + N`` on lane 1 (``m_fr_data1``).
Both come from lane word address ``c*0x1000 + i*(N/4) + t/4``, byte
``t mod 4``, lane 0
through channel 1 and lane 1 through channel 2. A word is read once every
four beats, in the cycle of beat ``t`` with ``t mod 4 = 0``.

An excision frame (kind ``XT_KIND_E``, no carrier word) of phase ``i`` and
frame ``f = desc.step[1:0]`` reads block ``(0, i)`` for ``f = 0`` and block
``(1, i)`` for ``f = 2``, like an X frame. For ``f = 1`` beat ``t`` carries
position ``t + N`` of channel 1 on ``m_fr_data0`` and position ``t`` of
channel 2 on ``m_fr_data1``, so channel 1 reads lane 1 at
``i*(N/4) + t/4`` and channel 2 reads lane 0 at ``0x1000 + i*(N/4) + t/4``.
The lane crossing is taken at the frame's first beat, so a ``go`` for the
next frame may arrive before the last read of the current one.

``m_fr_desc`` carries ``s_prep_desc`` unchanged.

Carrier NCO
-----------

Block position ``m`` of block ``b`` is capture sample
``s = (c*2N + m)*K + i``. Its NCO phase is the 32-bit word::

    phase(s) = (s * fcw) mod 2^32          fcw = desc.fcw

The start phases are built during preparation from shifts and three 32-bit
additions, one per cycle, with no multiplier. Lane 0 starts at
``phase(c*2N*K + i)``, lane 1 at ``phase((c*2N + N)*K + i)``, and both
advance by ``(K * fcw) mod 2^32`` per beat.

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
both high. ``s_vcmd_ready`` is high when no verify stream runs, no search
frame is being read and ``go`` is low. While a verify stream runs,
``prep_done`` stays low, so no search frame can start.

The stream carries all ``4*N*K`` capture samples in natural order, two per
cycle, for ``2*N*K`` cycles with no gap. Beat ``u`` carries samples ``2u``
(``m_vs_data0``) and ``2u + 1`` (``m_vs_data1``) with ``m_vs_index = 2u``.
The NCO phase of sample ``s`` is ``(s * s_vcmd_fcw) mod 2^32``, and the
rotator and scale are those of the search frames (the value is
``data * 2^-11``). The first beat leaves ``K + 10`` cycles after the cycle of
acceptance.

The capture is read in groups of ``4K`` samples, which lie in ``K`` words at
the same offset of the ``K`` blocks of one channel. The ``K`` words of a
group are read in ``K`` consecutive cycles, one word per cycle, through
channel 1 when the words are in lane 0 and through channel 2 when they are in
lane 1, so two reads never meet in one bank.

Flush
-----

``flush`` empties the holding register, stops the frame being read, stops a
verify stream and clears every valid in the pipeline, so nothing more leaves
on ``m_fr_*`` or ``m_vs_*`` until the next ``go`` or command. A frame or
stream cut by ``flush`` has no last beat.

Assertions
----------

The bound checker (``dv/sva/xt_wipe_sva.sv``) checks that ``go`` comes only
while ``prep_done``, that frames and verify streams are contiguous and of the
stated length, that channel 1 only reads lane 0 and channel 2 only lane 1,
that every request lies in the capture region, and that outputs are zero
when not valid.
