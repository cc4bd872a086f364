xt_fold
=======

xt_fold is the frame source of the folded replica. For an H descriptor with
replica base ``p`` (``desc.code_base``) and ``N = 2^desc.log2n``, and the
job's fold count ``F``, it streams the ``2N``-point frame::

    r(n) = sum over j = 0 .. F-1 of v(c((p + j*N + n) mod L))     n < N
    r(n) = 0                                                      N <= n < 2N

where ``c`` is the code of the interface specification (section "Code
generation") and ``v(0) = +1``, ``v(1) = -1``. A segment that runs past the
end of the code continues at chip 0. The unit holds 32 code generators, one
per segment, that step one chip per cycle. It gets their start states from
the shared jump engine while the previous frame streams.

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
   * - ``job``
     - in
     - 352
     - Active job; ``XT_JOB_F`` is taken with each descriptor
   * - ``code_cfg``
     - in
     - 80
     - Code configuration of the job, registered once inside the unit and
       taken from that copy with each descriptor, so it must be stable one
       cycle before (the sequencer sets it at job start)
   * - ``s_prep_valid``, ``s_prep_ready``
     - in/out
     - 1
     - Descriptor handshake; ``ready`` is high while no frame is held
   * - ``s_prep_desc``
     - in
     - 128
     - Descriptor of the next frame
   * - ``prep_done``
     - out
     - 1
     - The held frame has all its segment states
   * - ``go``
     - in
     - 1
     - Start the held frame, only while ``prep_done``
   * - ``flush``
     - in
     - 1
     - Drop the held frame and the frame being streamed
   * - ``m_jreq_valid``, ``m_jreq_ready``
     - out/in
     - 1
     - Jump request to client port 2 of the jump engine
   * - ``m_jreq_cfg``
     - out
     - 80
     - Code configuration of the request
   * - ``m_jreq_phase``
     - out
     - 25
     - Segment start phase
   * - ``s_jresp_valid``
     - in
     - 1
     - Jump response pulse for this client
   * - ``s_jresp_state``, ``s_jresp_phase``
     - in
     - 25
     - Register content and reduced phase of the response
   * - ``m_fr_valid``, ``m_fr_first``, ``m_fr_last``
     - out
     - 1
     - Frame beat marks
   * - ``m_fr_data0``
     - out
     - 32
     - ``[31:16]`` ``r(t)``, ``[15:0]`` zero
   * - ``m_fr_data1``
     - out
     - 32
     - Zero (points ``N`` to ``2N-1``)
   * - ``m_fr_desc``
     - out
     - 128
     - Descriptor of the frame, from the first beat to the last
   * - ``m_fr_exp``
     - out
     - 8
     - Zero

Every frame output is zero when ``m_fr_valid`` is low.

Frame
-----

Beat ``t`` (``t`` = 0 to ``N-1``) carries ``r(t)`` as a 16-bit signed real
part in ``m_fr_data0`` and the zero point ``t + N`` in ``m_fr_data1``. The
value lies between ``-F`` and ``F`` and the exponent is 0. The first beat
leaves exactly 16 cycles after ``go`` and the ``N`` beats follow with no
gap. ``log2n`` must be 10 to 13 and ``F`` 1 to 32 (a larger ``F`` acts as
32).

Preparation
-----------

The unit takes a descriptor when ``s_prep_ready`` is high, together with
``F`` from the job bus and ``code_cfg``. It asks the jump engine for the
``F`` segment starts ``p``, ``p + N``, ``p + 2N`` and so on, one request at a
time. Each phase is the previous one plus ``N``, less ``L`` when the sum
reaches ``L``, so ``p`` must be below ``L``. The state and the reduced phase
of each response go into a bank of 32 registers, and ``prep_done`` rises
with the last response.

``go`` empties the holding register, so ``s_prep_ready`` rises in the next
cycle and you can hand over the next descriptor while the frame streams. The
bank is copied into the generators 12 cycles after ``go``. The requests of
the next frame wait for that copy.

A segment costs one jump round trip, the engine latency (see the xt_codegen
page) plus 2 cycles, and the first request of a new configuration rebuilds
the engine's tables. With the default code a fold of ``F = 32`` is ready
about 540 cycles after its descriptor, and with a code of 25 bits about 670
cycles, so the preparation hides behind a frame of ``N = 1024`` when the
other clients leave the engine free. The tests print the longest
preparation they saw.

Timing
------

The generators are loaded 12 cycles after ``go`` and step one chip per
cycle for ``N`` cycles. The ones among the ``F`` chips are counted in groups
of eight, the groups are added, and ``r = F - 2 * ones`` is registered at
the output, so the first beat leaves at ``go + 16``. Issue ``go`` at least
``N`` cycles after the previous one. Frames started exactly ``N`` cycles
apart are back to back, because the load for the next frame falls in the
cycle of the last chip of the current one.

Flush
-----

``flush`` clears the held frame, the beats in the adder pipeline and the
frame being streamed, and no output beat follows it. A jump request that is
waiting for ``ready`` stays up until it is granted, and the response to it is
dropped. You can hand over a new descriptor in the cycle after the flush.
