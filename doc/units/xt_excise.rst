xt_excise
=========

xt_excise removes narrowband interference from a capture before the search
reads it. A job asks for it with ``JOB_EXCISE[0]``. The capture of every
activation of that job is then cleaned in the frequency domain: each phase is
cut into three overlapping windowed frames, the engine transforms them, the
bins that stand out above the noise floor of their frame are set to zero,
the engine transforms the frames back, and a pack pass adds the overlaps,
requantizes the sum to the 4-bit capture format and writes it over the
capture. A job with fold factor ``P`` above 1 (``JOB_CTRL[26:25]``) has a
longer capture, and each of its phases is cut into ``2P + 1`` frames instead
of three. Every later reader of the capture (the search, the verifier and its
refinement, and the tracker's handoff pass) reads the cleaned samples.

With ``JOB_EXCISE[0]`` clear nothing of this runs, and the capture and every
result are bit for bit those of a job without excision.

xt_excise sits beside xt_xmul and xt_specwr and adds no memory port. It
reads the capture through xt_wipe, sees the engine output, reads stored
frames through xt_xmul's product port, has its inverse frames written by
xt_specwr, and writes the cleaned capture through the ingress write port.
The sequencer issues its frames and moves the bank ownership.

Commands
--------

The sequencer starts an activation with a start command and then sends
one command per scan, inverse frame and pack pass. ``s_cmd_ready`` is high
when the pass can start, and a command is taken in a cycle with
``s_cmd_valid`` and ``s_cmd_ready`` both high. ``m_done`` pulses for one
cycle at the end of each power sum, scan, inverse read and pack pass (bits
0 to 3).

.. list-table::
   :header-rows: 1

   * - Input
     - Width
     - Meaning
   * - ``s_cmd_pass``
     - 2
     - 0 start, 1 scan, 2 inverse frame, 3 pack pass
   * - ``s_cmd_log2n``, ``s_cmd_log2k``, ``s_cmd_log2p``
     - 4, 2, 2
     - Job size, taken with the start command
   * - ``s_cmd_thr``
     - 8
     - ``JOB_EXCISE[15:8]``, taken with the start command
   * - ``s_cmd_phase``, ``s_cmd_frame``
     - 2, 4
     - Frame ``(i, f)`` of a scan or an inverse frame, phase ``i`` of a
       pack pass
   * - ``s_cmd_base0``
     - 16
     - Buffer of the frame, or ``B(i, 0)`` of a pack pass
   * - ``s_cmd_desc``
     - 128
     - Descriptor of an inverse frame

Frames
------

Phase ``i`` of a capture with fold factor ``P`` holds ``2(P+1)N`` samples:
the ``(P+1)N`` samples of channel 1 followed by the ``(P+1)N`` samples of
channel 2. Position ``u`` (0 to ``2(P+1)N - 1``) of the phase is capture
sample ``s = u*K + i``, that is channel ``c = u >= (P+1)N`` and position
``m = u - c*(P+1)N`` of the channel, where ``c`` is 0 for channel 1 and 1
for channel 2 as in the capture layout. At ``P = 1`` a phase holds ``4N``
samples.

Excision cuts each phase into ``2P + 1`` frames of ``2N`` points at a hop of
``N``. Frame ``f`` (0 to ``2P``) holds positions ``f*N`` to
``f*N + 2N - 1``. Point ``n`` of frame ``f`` is position ``u = f*N + n``.
Frames 0 to ``P - 1`` lie in channel 1, frame ``P`` straddles the two
channels, and frames ``P + 1`` to ``2P`` lie in channel 2. At ``P = 1`` these
are frame 0 (channel 1), frame 1 (straddling) and frame 2 (channel 2). Every
position lies in one frame (the first ``N`` of frame 0 and the last ``N`` of
frame ``2P``) or in two.

Each frame is weighted by a window that rises over its first half and falls
over its second half. Frame 0 is flat over its first half and frame ``2P``
flat over its second half. Where two frames overlap their weights add up to
exactly 1.0, so an untouched frame set adds back to the input.

Window
~~~~~~

The rising half is read from a table ``T`` of 1,024 weights with 15
fraction bits::

    T[j] = floor(32768 * sin^2(pi * (j + 0.5) / 2048) + 0.5)    j = 0 .. 511
    T[j] = 32768 - T[1023 - j]                                  j = 512 .. 1023

Only the first 512 entries are stored. ``T[j]`` for ``j < 512`` is below
16,384. With ``h = log2(N) - 10`` (0 to 3) the weight of point ``n`` of
frame ``f`` is:

.. list-table::
   :header-rows: 1

   * - Point
     - Frame 0
     - Frames 1 to ``2P - 1``
     - Frame ``2P``
   * - ``n < N``
     - 32768
     - ``T[n >> h]``
     - ``T[n >> h]``
   * - ``n >= N``
     - ``32768 - T[(n - N) >> h]``
     - ``32768 - T[(n - N) >> h]``
     - 32768

Above ``N = 1,024`` the window steps every ``2^h`` points. The overlap still
sums to exactly 32768 at every position. At N = 8,192 the steps leave bins
50 or more away from a carrier at most 72 dB below the carrier's largest bin
(110 dB with an exact window), far below the noise of a frame at the
interferer level for which excision is specified. The table is generated into ``rtl/`` by its
committed generator.

Arithmetic
----------

Every result of this section is exact. The bit-exact model
``dv/model/xt_excise.py`` computes it, and the unit and top-level tests
compare against the model.

Forward pass
~~~~~~~~~~~~

The frame is read through xt_wipe with a frequency word of zero. Point ``n``
is the wipe output ``(dI, dQ)`` of its capture sample (16 bits, exponent
-11, the same values as an X frame of that sample with no Doppler). The
window multiplies each component with ``w`` from the table above::

    x = (d * w + 2^14) >>> 15

which leaves a weight of 32768 exact. The frame enters the engine with
exponent -11 as a forward transform. Its output is the spectrum mantissas
``X[k]`` for ``k = 0 .. 2N-1``, the frame exponent ``ex`` and the largest
component, as for any frame (see the xt_fft page).

Power sum
~~~~~~~~~

With ``P[k] = Xr[k]^2 + Xi[k]^2`` (31 bits unsigned) the forward pass also
sums::

    S = sum of P[k] over the 2N bins          (45 bits unsigned)

S is taken on the engine output as the frame streams, so it is ready with
the frame's last beat.

Scan
~~~~

The scan reads the stored spectrum once. With ``L = log2(2N)`` and the
threshold factor ``thr`` (``JOB_EXCISE[15:8]``, the factor is ``thr/16``), a
bin belongs to the floor when::

    P[k] << (L + 4)  <=  thr * S

The scan sums the floor bins and counts them::

    F = sum of P[k] over the floor bins       (45 bits unsigned)
    C = number of floor bins                  (15 bits, 1 to 2N)

C is never zero: the smallest bin is at most the mean, and ``thr`` is at
least 4.0. A frame of zeros has ``S = F = 0`` and ``C = 2N``.

Zeroing and inverse pass
~~~~~~~~~~~~~~~~~~~~~~~~

The inverse pass reads the spectrum again in natural order. A bin is set to
zero, both components, when::

    (C * P[k]) << 4  >  thr * F

and is passed unchanged otherwise. The number ``Z`` of zeroed bins of the
frame is counted (15 bits). The smallest bin is never zeroed, so ``Z`` is at
most ``2N - 1``. The frame enters the engine as an inverse transform with
input exponent ``ex``. Its output is the time frame ``y[n]`` for
``n = 0 .. 2N-1`` (16-bit mantissas) with exponent ``ey``. The value
``y[n] * 2^ey`` is about ``2N`` times the windowed, cleaned point ``n`` in
units of one capture LSB (the wipe path has a gain of 32767/32768 and turns
every sample by the same 0.18 degrees).

Because the floor excludes only bins above the frame mean, every bin that
the inverse pass keeps is a floor bin.

Activation scale
~~~~~~~~~~~~~~~~

Every scan of the activation ends before its first inverse frame. One
output exponent ``G`` is then set for the whole activation from the largest
floor power of its ``(2P+1)K`` frames. For frame ``t`` with forward exponent
``ex_t`` and floor sum ``F_t``::

    g_t = ex_t + ceil((bitlength(F_t) - 4) / 2)
    G   = min(L + 1, max(L - 14, max over t of g_t))
    shift = G - L + 14                        (0 to 15)

``bitlength(0)`` is 0, and the ceiling rounds toward plus infinity (for
example ``ceil(-3/2) = -1``). ``F_t * 4^ex_t`` is an upper bound of the mean
of ``|y * 2^ey|^2`` over the frame's points, because every kept bin is a
floor bin, so ``G`` is the smallest exponent (within its limits) for which
the floor power per point of every frame is below ``16 * 4^G``. The cleaned samples are ``2^(14 - shift)`` times the
capture's own scale. A capture of noise at 3 LSB rms per component gives
shift 14 (unchanged scale). A capture whose noise sits below an interferer
gives a smaller shift, so the cleaned samples fill the 4-bit range again.
The limits are reached by a capture of zeros (0) and a capture of full-scale
random samples (15).

Pack pass
~~~~~~~~~

For each position ``u`` of phase ``i`` the pack pass takes the one or two
time frames ``f`` that hold it, with mantissa ``y_f`` at point ``u - f*N``
and exponent ``ey_f``, and aligns them to the larger exponent ``E``::

    E = max(ey_f of the frames that hold u)
    z = sum over those frames of rnd(y_f, min(E - ey_f, 16))

where ``rnd(v, a) = (v + 2^(a-1)) >>> a`` for ``a > 0`` and ``v`` for
``a = 0``, so ``z`` fits in 17 bits. It then requantizes ``z`` with
``r = G - E`` (from -22 to 26)::

    v = rnd(z, r)              r >= 0
    v = z * 2^(-r)             r < 0
    q = min(7, max(-7, v))

which is the symmetric 4-bit range of xt_ingress. When ``r`` is -3 or less
every nonzero ``z`` saturates, so the shift left can stop at 3. ``q`` of
both components is written as capture sample ``s`` of position ``u``, four
samples a word, in the capture layout of the interface specification.

The pack pass of a phase takes the positions ``N`` at a time as blocks
``g = 0`` to ``2P + 1`` (``u = g*N + o``), two blocks per beat. Group ``j``
(0 to ``P``) takes offset ``o`` of blocks ``2j`` and ``2j + 1`` in beat
``j*N + o``, so a pass has ``(P+1)N`` beats. Block ``2j`` adds point
``N + o`` of frame ``2j - 1`` and point ``o`` of frame ``2j``, and block
``2j + 1`` adds point ``N + o`` of frame ``2j`` and point ``o`` of frame
``2j + 1``. The first group has no frame ``-1`` and the last no frame
``2P + 1``, so those two groups read three words a beat, and the groups in
between read four. Block ``g`` is block ``b`` of channel ``c`` (``c = 1``
for ``g > P``, ``b = g - c*(P+1)``) and goes to lane ``b & 1`` of the
capture. At even ``P`` the two blocks of the group that straddles the
channels go to the same lane, at two addresses. At ``P = 1`` every word of a
phase is written exactly as before, in the same cycles.

Order of frames and passes
--------------------------

Frame ``(i, f)`` is frame ``f`` of phase ``i``. The sequencer issues the
forward frames in the order ``(0..K-1, 0)``, then ``(0..K-1, 1)``, and so on
to ``(0..K-1, 2P)``. Frames 0 to ``P - 1`` of every phase need channel 1
only, so they can start as soon as the capture's first half (channel 1) is
complete and its banks have passed to the wipe port. The later frames start
after ``cap_done``. At the 40 MS/s input rate the frames of channel 1
therefore run while channel 2 is still arriving.

The scan of a frame starts after its spectrum has been written (the done
pulse of xt_specwr) and may run while later forward frames stream. When all
``(2P+1)K`` scans have ended, ``G`` is set, and the inverse frames follow in
the order ``(i, 0)`` to ``(i, 2P)`` for ``i = 0 .. K-1``. The pack pass of
phase ``i`` starts after its ``2P + 1`` time frames have been written. At
``P = 1`` it may run while the inverse frames of the next phase stream. At
``P`` above 1 a middle group takes the scan and inverse reader's lane 0
channel for its fourth read, so xt_excise holds an inverse frame until the
pack pass has ended and a pack pass until the reader is idle. The search's
first frame is issued after the last pack write.

The results of this page do not depend on the timing. Only the order
constraints above are required: a scan after its own forward frame, every
scan before the first inverse frame, an inverse frame after its own scan,
and a pack pass after its phase's ``2P + 1`` inverse frames.

When the job keeps its replica, the H frames are not computed during the
capture as without excision, because the excision frames use those banks.
They are issued after the last pack write, ahead of the first bin.

Cycles after the capture end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At 40 MS/s channel 2 takes far longer to arrive than the ``K`` frames 0 and
their scans, so everything of them is hidden behind the capture. The work
left after ``cap_done`` follows one path, with ``L = log2(2N)``:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Frames 1 and 2, ``go`` of the last one
     - ``(2K - 1) * N``
   * - Last forward frame written (engine latency and output beats)
     - ``2N + 6L``
   * - Its scan
     - ``N``
   * - ``3K`` inverse frames, the last one written
     - ``(3K - 1) * N + 2N + 6L``
   * - Last pack pass
     - ``2N``
   * - Replica frames of the ``S`` kept steps, after the last pack write
     - ``S * N``

Each of the ``5K + 2 + S`` frames and passes on the path is allowed 64
cycles of command, prepare and write latency on top. The cycles that
excision adds to a one-bin job at ``P = 1`` after the capture end are
therefore at most::

    (5K + 5 + S) * N + 12L + 64 * (5K + 2 + S)

The replica frames count because a job without excision computes them
during the capture.

At one sample per cycle channel 2 arrives in ``2NK`` cycles, still longer
than the ``KN`` cycles in which the frames 0 enter the engine, and the
frames 0 and their scans end before the first frame 1 is written. The path
after ``cap_done`` is then the one above, so the same bound holds at that
rate. The four ``top_exc_search_rate_*`` tests of ``make test``
(N = 4,096, K = 1) check it at 40 MS/s and at one sample per cycle.

.. list-table:: Cycles added by excision to a one-bin job after the capture end (``make test FILTER=top_exc_search_rate``)
   :header-rows: 1

   * - Test
     - Input rate
     - ``S``
     - Added cycles
     - Bound
   * - ``top_exc_search_rate_nth2_slow``
     - 40 MS/s
     - 4
     - 57,636
     - 58,204
   * - ``top_exc_search_rate_nth4_slow``
     - 40 MS/s
     - 6
     - 65,828
     - 66,524
   * - ``top_exc_search_rate_nth2_fast``
     - one sample a cycle
     - 4
     - 57,404
     - 58,204
   * - ``top_exc_search_rate_nth4_fast``
     - one sample a cycle
     - 6
     - 57,404
     - 66,524

With ``K = 1`` only one of the three forward frames hides, about ``N``
cycles. With ``K = 4`` the four frames 0 and their scans hide, a third of
the forward pass. The fast tests add the same cycles at ``S = 4`` and
``S = 6`` because their jobs without excision compute only part of the
replica frames during the capture, and the replica frames left after the
capture end count in both jobs.

At ``P`` above 1 the ``PK`` frames of channel 1 hide behind channel 2, and
the ``(P+1)K`` later forward frames, ``(2P+1)K`` inverse frames and ``K``
pack passes of ``(P+1)N`` beats follow the capture end. No top-level test
measures these cycles yet, so this page gives no bound for them.

Frame descriptors
~~~~~~~~~~~~~~~~~

Excision frames use kind ``XT_KIND_E`` (3). ``inverse`` tells a forward
frame from an inverse one, ``phase`` is ``i``, the low four bits of
``step`` are ``f`` (field ``XT_DESC_FRAME``, bits 15:12, 0 to ``2P``),
``wbase`` is the lane word address of the frame buffer (below), and
``log2n`` and ``log2k`` are the job's. ``chan`` and ``bin`` are zero. The
descriptor does not carry ``P``: xt_wipe takes it from ``cfg_log2p`` and
xt_excise from ``s_cmd_log2p``. xt_wipe returns point ``n`` of the frame
(position ``f*N + n``) on ``data0`` and point ``N + n`` on ``data1`` of beat
``n``, each read at its own address of the capture layout.

Buffers
-------

The capture uses lane banks 0 (channel 1) and 1 (channel 2). The other 24
banks hold the frame buffers. Frame ``(i, f)`` has the buffer starting at
lane word address::

    B(i, f) = 0x2000 + ((2P + 1)*i + f) * max(N, 4096)

in both lanes, so the frames of a phase sit in consecutive buffers and the
pack pass needs only ``B(i, 0)``. Its spectrum and later its time frame are written there like
an X spectrum: point ``k`` in lane ``k >= N`` at offset ``k mod N``. The
time frame overwrites the frame's own spectrum. That is safe because the
inverse pass is the last read of the spectrum and the engine's first output
beat of a frame comes after its last input beat (the latency of
``N + 6L - 3`` cycles is longer than the ``N`` beats of the frame). Every
buffer has banks of its own, so a scan, an inverse read and a pack read
never share a bank with the engine output.

.. list-table:: Banks per lane used by the frame buffers
   :header-rows: 1

   * - N
     - K
     - Buffer size (words per lane)
     - Banks per lane
     - Lane banks
   * - 1,024
     - 1, 2, 4
     - 1,024
     - 3, 6, 12
     - 2 to ``1 + 3K``
   * - 2,048
     - 1, 2, 4
     - 2,048
     - 3, 6, 12
     - 2 to ``1 + 3K``
   * - 4,096
     - 1, 2, 4
     - 4,096
     - 3, 6, 12
     - 2 to ``1 + 3K``
   * - 8,192
     - 1, 2
     - 8,192
     - 6, 12
     - 2 to ``1 + 6K``

A buffer below 4,096 words leaves the rest of its bank unused, so at most
``3K * max(N, 4096)`` words per lane are taken, which is 49,152 (12 banks)
at ``N*K = 16,384`` and with ``K = 4`` at every N. Every legal N and K fits
the 12 banks per lane above the capture.

At ``P`` above 1 every frame of the activation keeps its own buffer until
its pack pass, because one scale is set from all scans before the first
inverse frame. The sequencer therefore accepts excision with ``P`` above 1
only when ``(2P + 1)*N`` is at most 24,576, and rejects the job with reason
20 otherwise. That leaves ``P = 2`` with ``N`` up to 4,096 and ``P = 4``
with ``N`` up to 2,048, so a buffer is always one bank. With ``K*P`` at most
4 the activation then takes ``(2P+1)K`` banks per lane:

.. list-table:: Banks per lane used by folded frame buffers
   :header-rows: 1

   * - P
     - N
     - K
     - Frames
     - Lane banks
   * - 2
     - 1,024 to 4,096
     - 1, 2
     - 5, 10
     - 2 to ``1 + 5K``
   * - 4
     - 1,024, 2,048
     - 1
     - 9
     - 2 to 10

Every accepted folded job fits the 12 banks per lane above the capture.
The bank map gives lane bank ``2 + t`` to buffer ``t = (2P+1)*i + f``
(``2 + 2t`` and ``3 + 2t`` at ``N = 8,192``, which only ``P = 1`` reaches).

Ownership
~~~~~~~~~

Ownership moves at frame boundaries only, and each lane-0 bank and its
lane-1 twin keep the same owner.

.. list-table::
   :header-rows: 1

   * - Banks
     - Owner
   * - capture, channel 1
     - ingress from arming to the end of the first half of the capture, then
       wipe until the last forward frame has left the engine input, then
       ingress until the last pack write, then wipe as without excision
   * - capture, channel 2
     - ingress from arming to ``cap_done``, then the same as channel 1
   * - frame buffer ``(i, f)``
     - engine output from the ``go`` of its forward frame to its done pulse,
       product from then until the last input beat of its inverse frame,
       engine output until the inverse frame's done pulse, product until the
       last read of its pack pass, then as the search's bank map says

The ingress port is idle once a capture is complete, so the pack pass uses
its write channel. The product port serves the scan, the inverse read and
the pack reads.

Budget, abort and errors
------------------------

Excision is part of the activation's first cell. The budget is checked when
a cell is visited, as without excision, so a budget stop never falls inside
excision. An activation whose budget runs out during excision still
completes excision and its first cell, and the job then goes back to the
queue with its next unvisited cell.

If the slot ends before the capture is complete, the capture is dropped as
without excision. Forward frames already issued drain from the engine, the
banks are released, nothing of the partial excision is kept, and the job
stays queued with its cursor unchanged.

An abort, or a ``mem_err_pulse`` of any port, during excision ends the
activation like any other stage: the sequencer stops issuing frames and any
pack write, waits until the engine has drained, and ends the job as aborted
(state 5) or with the error state (6). A pack pass that was cut short
leaves a partly cleaned capture, which nothing reads.

A job that resumes after a budget stop takes a fresh capture in a later
slot and cleans it again, with a new shift.

Results
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``RES_EXCISE[0]``, result bit ``XT_RES_EXC_ON``, record beat 2 ``[63]``
     - The activation that ends the job completed its pack pass
   * - ``RES_EXCISE[12:8]``, ``XT_RES_EXC_SHIFT``, record beat 2 ``[44:40]``
     - ``shift`` of that activation (0 to 15)
   * - ``RES_EXCISE[30:16]``, ``XT_RES_EXC_ZEROED``, record beat 2 ``[62:48]``
     - Largest ``Z`` over the ``(2P+1)K`` frames of that activation

All three fields are zero when the job did not ask for excision, when it
ends while queued or armed, and when its last activation ended before the
last pack write (an abort or an error during excision). A detection, a
search that ends not found, and an abort or error after excision report the
fields of their activation. Note that ``JOB_CONF_THR`` applies to the
cleaned samples, whose scale is ``2^(14 - shift)`` times the capture's.

Registers
---------

``JOB_EXCISE`` (0x23C) is a shadow register like the other job registers:
RW, reset value 0, copied into the job when ``JOB_CMD[0]`` is written, so a
later write affects only later jobs. A job with ``JOB_EXCISE[0]`` set and
``JOB_EXCISE[15:8]`` below 0x40 is rejected with reason 16.
``JOB_EXCISE[15:8]`` is ignored when ``[0]`` is clear. ``RES_EXCISE`` resets
to 0 and changes only with the result of its link.

Choosing the threshold
~~~~~~~~~~~~~~~~~~~~~~

A larger ``thr`` zeroes fewer bins of noise and signal but leaves more of a
weak interferer. On noise alone the loss of zeroing is small at
``thr = 0x60`` (6.0) and grows quickly below 4.0, which is why 0x40 is the
minimum. The loss study (``make loss``) runs at 0x60.

Limits
------

The live tracking lane reads the 8-bit sample stream directly and gets no
excision. An interferer on a tracked link must be handled before the block.

The interferer takes its share of the 4-bit capture's range before excision
can remove it. With the capture's total level set by ``REQUANT`` as without
interference (about 3 LSB rms per component), the noise under an interferer
20 dB above it is only about 0.3 LSB rms, and the capture's own
quantization, not the excision, then sets the loss. Excision is specified
for a single interferer (a carrier or a band of about 1 % of the sample
rate) up to 20 dB above the noise power of the capture.

At 20 dB the excision path loses at most 0.21 dB against floating-point
excision of the same 4-bit capture, and about 3 dB against floating-point
excision of the unquantized input, nearly all of it in the capture
(``make loss``). The capture's share falls with the level. For a carrier
halfway between bins it is 0.12 dB at 6 dB, 0.39 dB at 10 dB and 0.88 dB at
14 dB (``dv/model/loss_study.py excision --interferer carrier_half --level
L --trials 400 --low -17 --high -11``), so the whole path stays within
0.5 dB of floating point up to about 10 dB.

Verification
------------

The bit-exact model ``dv/model/xt_excise.py`` returns the cleaned capture
words, the shift, the zeroed count of every frame, and every intermediate
(windowed frames, spectra with exponents, S, F, C, the zeroed bins, and the
time frames with exponents). The acquisition model runs it when the job asks
for excision, so the top-level tests compare the search results, and the
cleaned capture word for word, against it. The floating-point reference
applies the same window, floor and zeroing rules in double precision, and
the loss study compares the two with and without an interferer.

The unit tests (``make test FILTER=^excise_``) drive xt_excise with the
model's wipe output and engine frames, in random order and timing within
the rules above, at ``P = 1`` for every N and K, at ``P = 2`` for N of
1,024 to 4,096 with K of 1 and 2, and at ``P = 4`` for N of 1,024 and
2,048, including a flush, a reset and moved time exponents. Each compares
every engine input beat, power sum, floor, count and capture word with the
model. The proof of the sequencer stage (``python3 dv/formal/run.py
--filter seq_excise``) covers every legal N, K and P. The top-level tests
of excision run at ``P = 1`` only.
