xt_ingress
==========

xt_ingress takes the AXI4-Stream sample input, keeps the 48-bit sample
counter, finds the slots, requantizes every sample to 4-bit I and Q, and
writes a capture into the shared memory through memory channel 0. It also
feeds every sample to the tracker. It accepts one beat in every cycle out of
reset and never applies backpressure.

The unit is a four-stage pipeline. A beat accepted in cycle ``t`` (the cycle
in which ``tvalid`` and ``tready`` are both high) produces every per-beat
output in cycle ``t+4``. The files are ``rtl/ingress/xt_ingress.v`` (top),
``rtl/ingress/xt_ingress_quant.v`` (requantizer) and
``rtl/ingress/xt_ingress_capture.v`` (capture index and packing), listed in
``rtl/ingress/ingress.f``.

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
   * - ``s_axis_sample_tvalid``
     - in
     - 1
     - Beat valid
   * - ``s_axis_sample_tready``
     - out
     - 1
     - Equal to ``rst_n``
   * - ``s_axis_sample_tdata``
     - in
     - 16
     - ``[7:0]`` I, ``[15:8]`` Q, two's complement
   * - ``s_axis_sample_tuser``
     - in
     - 4
     - ``[2:0]`` link, ``[3]`` slot active
   * - ``s_axis_sample_tlast``
     - in
     - 1
     - Last beat of a slot
   * - ``requant_shift``
     - in
     - 3
     - Requantization shift ``s``, sampled at each slot start
   * - ``cap_arm``
     - in
     - 1
     - Level, a capture may start
   * - ``cap_link``
     - in
     - 3
     - Link to capture
   * - ``cap_log2n``
     - in
     - 4
     - ``log2 N``, 10 to 13
   * - ``cap_log2k``
     - in
     - 2
     - ``log2 K``, 0 to 2, with ``K*N`` at most 16,384
   * - ``cap_log2p``
     - in
     - 2
     - ``log2 P``, 0 to 2, with ``K*P`` at most 4 and ``N*K*P`` at most
       16,384
   * - ``cap_abort``
     - in
     - 1
     - Pulse, cancel the capture
   * - ``cap_start``
     - out
     - 1
     - Pulse, a capture has started
   * - ``cap_time``
     - out
     - 48
     - Sample time of capture sample 0, held until the next ``cap_start``
   * - ``cap_half``
     - out
     - 1
     - Pulse, the last word of channel 1 (lane bank 0) has been written
   * - ``cap_done``
     - out
     - 1
     - Pulse, the last word of the capture has been written
   * - ``cap_drop``
     - out
     - 1
     - Pulse, the slot ended before the capture was complete
   * - ``slot_start``
     - out
     - 1
     - Pulse, first beat of a slot
   * - ``slot_link``
     - out
     - 3
     - Link of the last slot start, held
   * - ``sample_time``
     - out
     - 48
     - Sample time that the next accepted beat will get
   * - ``sat_event``
     - out
     - 1
     - Pulse, an in-slot sample has a saturated component
   * - ``m_trk_valid``
     - out
     - 1
     - Tracker beat valid, one per accepted beat
   * - ``m_trk_sample``
     - out
     - 16
     - ``{Q[7:0], I[7:0]}`` as received, before requantization
   * - ``m_trk_link``
     - out
     - 3
     - ``tuser[2:0]`` of the beat
   * - ``m_trk_active``
     - out
     - 1
     - The beat lies in a slot (``tuser[3]``)
   * - ``m_trk_first``
     - out
     - 1
     - The beat starts a slot
   * - ``m_trk_last``
     - out
     - 1
     - The beat is in a slot and has ``tlast`` high
   * - ``m_trk_time``
     - out
     - 48
     - Sample time of the beat
   * - ``m_mem_req``
     - out
     - 1
     - Write request on memory channel 0
   * - ``m_mem_we``
     - out
     - 1
     - Equal to ``m_mem_req``
   * - ``m_mem_addr``
     - out
     - 17
     - ``[16]`` lane, ``[15:0]`` lane word address
   * - ``m_mem_wdata``
     - out
     - 32
     - Four packed samples

Every output is registered except ``s_axis_sample_tready``. Outputs that
carry data are zero when their valid or pulse is low, except the held
``cap_time``, ``slot_link`` and ``sample_time``.

Sample counter and slots
------------------------

``sample_time`` counts every accepted beat, inside or outside a slot. Its
value in cycle ``t`` is the sample time of a beat accepted in cycle ``t``,
and it increments at the end of that cycle. It wraps at ``2^48``.

A beat starts a slot when ``tuser[3]`` is high and the previous accepted beat
had ``tuser[3]`` low, another link, or ``tlast`` high. The first beat after
reset starts a slot if its ``tuser[3]`` is high. Every beat with ``tuser[3]``
high lies in a slot. For a slot start, ``slot_start`` pulses and
``slot_link`` takes the link in cycle ``t+4``.

Requantization
--------------

The shift is taken from ``requant_shift`` in the cycle in which the first
beat of a slot is accepted. Values 5 to 7 act as 4. The shift applies to that
beat and to every later beat up to the next slot start, idle beats included.
After reset the shift is 0 until the first slot start. Each component ``x``
becomes::

    r = (x + 2^(s-1)) >>> s      (s > 0)
    r = x                        (s = 0)
    q = min(7, max(-7, r))

``sat_event`` pulses in cycle ``t+4`` for a beat with ``tuser[3]`` high whose
I or Q has ``r`` outside -7 to 7. It does not pulse for idle beats.

Tracker stream
--------------

Every accepted beat appears on ``m_trk_*`` in cycle ``t+4``, idle beats
included (``m_trk_active`` low). ``m_trk_first`` marks a slot start and
``m_trk_last`` an in-slot beat with ``tlast`` high. A slot that ends because
the next beat is idle or of another link has no ``m_trk_last``.

Capture
-------

A capture starts at a slot start beat accepted in cycle ``t`` when all of
these hold:

* ``cap_arm`` is high in cycle ``t``.
* The beat's link equals ``cap_link`` in cycle ``t``.
* No capture is running, counting one whose start beat is still in the
  pipeline.
* No capture started at a beat accepted in cycles ``t-4`` to ``t-1``, even
  one that has since been dropped or cancelled.
* ``cap_abort`` is low in cycle ``t+1``.

``cap_log2n``, ``cap_log2k`` and ``cap_log2p`` are taken in cycle ``t``
and hold for the whole capture. ``cap_start`` pulses in cycle ``t+4`` and ``cap_time`` takes
the beat's sample time in the same cycle.

The sequencer must lower ``cap_arm`` in the cycle after ``cap_start``
(cycle ``t+5``), also when ``cap_drop`` comes with ``cap_start`` or soon
after it, and raise it again only for a new arming. The four cycles of
refusal last until the ingress sees ``cap_arm`` fall. A slot start of the
armed link accepted in cycles ``t+1`` to ``t+4`` after a capture's start
beat in cycle ``t`` therefore never begins a capture, and one accepted in
cycle ``t+5`` or later begins a capture only when the sequencer has armed a
job again. A job whose capture was dropped is captured at a later slot
start, after it has been armed again.

The capture takes the ``2*(P+1)*N*K`` consecutive beats of the slot that
begin with the start beat, where ``P`` is the fold factor (``P = 1``, the
capture of ``4*N*K`` samples, when ``cap_log2p`` is 0). It stores them in
the layout of the interface specification (section "Capture layout").
Sample ``s`` has channel ``c = s / ((P+1)*N*K)``, phase ``i = s mod K``,
position ``m = (s mod (P+1)*N*K) / K`` and block ``b = m / N``. The sample
goes to byte ``m mod 4`` of the word at::

    m_mem_addr[16]   = b & 1
    m_mem_addr[15:0] = c*0x1000 + (b >> 1)*(N*K/4) + i*(N/4) + (m mod N)/4

Channel 1 is in bank 0 of each lane and channel 2 in bank 1, at every legal
N, K and P, so the banks of channel 1 can pass to a reader while channel 2
is still being written. The index counts the phase, the position within the
block, the block and the channel, each with its own wrap, so it needs no
multiply or divide.

One packing register per phase collects four samples. The beat that fills
byte 3 (``m mod 4 = 3``) issues the write of the whole word in cycle
``t+4``, so the ingress writes at most one word per cycle and at most one
word per accepted beat, and it never falls behind. A capture writes
``(P+1)*N*K/2`` words, each exactly once, in order of the beat that
completes it. Of the words of a channel, lane 0 takes
``ceil((P+1)/2)*N*K/4`` and lane 1 ``floor((P+1)/2)*N*K/4`` (``N*K/4`` each
at ``P = 1``). The last word is written by sample ``2*(P+1)*N*K - 1``, and
``cap_done`` pulses in the cycle of that write request (cycle ``t+4`` of the
last beat). The memory checks ownership against the owner in the cycle of
the request, so you can move the capture banks to another port as soon as
you see ``cap_done``.

Channel 1 is complete one half earlier. Sample ``(P+1)*N*K - 1`` writes the
last word of lane bank 0, and ``cap_half`` pulses in the cycle of that write
request, so you can move lane bank 0 to a reader as soon as
you see ``cap_half`` while channel 2 is still written to lane bank 1.
``cap_half`` follows the rules of ``cap_done``: it pulses once per capture,
before ``cap_done``, and never for a beat that ends the capture with a drop
(a beat with ``tlast`` high on sample ``(P+1)*N*K - 1`` gives ``cap_drop``
only) or after ``cap_abort`` has cancelled the capture. A capture dropped or
aborted later in channel 2 has given ``cap_half`` and gives no
``cap_done``.

Capture drop
~~~~~~~~~~~~

The slot ends before the capture is complete in two ways:

* A beat of the capture other than sample ``2*(P+1)*N*K - 1`` has ``tlast``
  high.
  That beat still belongs to the capture, and if it completes a word the
  word is written in cycle ``t+4``. ``cap_drop`` pulses in cycle ``t+4``.
* A beat arrives with ``tuser[3]`` low, with another link, or starting a new
  slot. That beat is not part of the capture, no write is issued for it, and
  ``cap_drop`` pulses in cycle ``t+4``.

After ``cap_drop`` the ingress writes nothing more for that capture. The
partly filled packing registers are discarded. If the slot's first beat also
has ``tlast`` high, ``cap_start`` and ``cap_drop`` pulse in the same cycle.
A beat that ends a running capture by starting another slot does not start
a capture itself.

Abort
~~~~~

``cap_abort`` in cycle ``a`` cancels the running capture and any capture
whose start beat was accepted before cycle ``a`` and has not yet given
``cap_start``. From cycle ``a+1`` on, the ingress issues no write,
``cap_start``, ``cap_half``, ``cap_done`` or ``cap_drop`` for it. Outputs already in
cycle ``a`` stand. A slot start accepted in cycle ``a`` or later is handled
normally.

Ordering
~~~~~~~~

For every capture, ``cap_start`` comes first, then the writes with
``cap_half`` on the last write of channel 1, then exactly one of ``cap_done``
or ``cap_drop``, unless the capture is aborted, in which case neither
follows. The ``cap_start`` of the next capture comes at least
one cycle after the ``cap_done`` or ``cap_drop`` of the previous one, and at
least five cycles after its ``cap_start``. Writes are issued only between ``cap_start`` (the
cycle of the first write at the earliest) and the end of the capture.
``m_mem_req`` is never high outside a capture.

Reset
-----

While ``rst_n`` is low, ``s_axis_sample_tready`` is low, every valid and
pulse output is low, ``sample_time``, ``cap_time`` and ``slot_link`` are
zero, the requantization shift is 0 and a running capture is abandoned
without ``cap_drop``. Beats in the pipeline are discarded. A beat in the
first cycle with ``rst_n`` high is accepted and gets sample time 0, and it
starts a slot if ``tuser[3]`` is high.

Timing summary
--------------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Beat accepted, ``sample_time`` is its time
     - ``t``
   * - ``requant_shift`` (slot start), ``cap_arm``, ``cap_link``,
       ``cap_log2n``, ``cap_log2k``, ``cap_log2p`` sampled
     - ``t``
   * - ``m_trk_*``, ``slot_start``, ``sat_event``, ``cap_start``,
       ``cap_half``, ``cap_done``, ``cap_drop``, ``m_mem_*`` write for the
       beat
     - ``t+4``

The pipeline has one registered stage for input, one for slot decode and
the capture index, one for requantization and the address, and one for the
packing registers and the write.
