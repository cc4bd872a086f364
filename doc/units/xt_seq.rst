xt_seq: job queue and search scheduler
======================================

xt_seq holds up to eight acquisition jobs, one per link, activates one at a
time on a capture of its link, and walks the job's Doppler-by-code-step grid
by handing frame descriptors to the three frame sources (xt_wipe, xt_fold and
xt_xmul) and starting them with ``go``. It owns the bank owner registers of
the shared memory, hands the capture to xt_verify on a detection candidate,
keeps the search cursor across false alarms, budgets and slots, and reports
every outcome on ``res``. xt_frame_mux, described at the end, merges the
three frame sources into the engine input.

The unit is split into these modules, all in ``rtl/seq``:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``xt_seq``
     - Top level, connections of the modules below, frame source merge
   * - ``xt_seq_control``
     - Job state machine, queued-job aborts, results and tracker handoff
   * - ``xt_seq_queue``
     - Job store, validation, link states, saved cursors
   * - ``xt_seq_coverage``
     - Coverage ``C(F, Nth)`` and ``C(F, Nth, P)``
   * - ``xt_seq_setup``
     - Activation arithmetic (window start, step base, kept replica)
   * - ``xt_seq_cell``
     - Cell cursor (bin, step, carrier word, code base), used twice
   * - ``xt_seq_sched``
     - Frame walker, descriptor queue, prepare and ``go``
   * - ``xt_seq_excise``
     - Excision stage: forward frames, pass commands, frame buffer owners
   * - ``xt_seq_banks``
     - Bank map, buffer state and bank owners
   * - ``xt_seq_budget``
     - Activation cycle counter and budget compare
   * - ``xt_frame_mux``
     - Engine input merge of the three frame sources

Ports
-----

Vectors over the three frame sources use index 0 for xt_wipe, 1 for xt_fold
and 2 for xt_xmul. Descriptor vectors hold source ``k`` at
``[128k+127:128k]``.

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
   * - ``job_submit``
     - in
     - 1
     - Submission pulse, with ``job``
   * - ``job``
     - in
     - 352
     - Job fields (``XT_JOB_*``)
   * - ``job_abort``, ``job_abort_link``
     - in
     - 1, 3
     - Abort pulse and the link whose job ends
   * - ``code_cfg_all``
     - in
     - 640
     - Code configuration of link ``L`` at ``[80L+79:80L]``
   * - ``job_answer``
     - out
     - 1
     - Answer pulse, three cycles after ``job_submit``
   * - ``job_accept``, ``job_reason``
     - out
     - 1, 5
     - Valid with ``job_answer``
   * - ``link_state``
     - out
     - 24
     - ``XT_JSTATE_*`` of link ``L`` at ``[3L+2:3L]``
   * - ``engine_busy``
     - out
     - 1
     - A job is active or a frame is in flight
   * - ``res_valid``, ``res``
     - out
     - 1, 224
     - Result pulse and fields (``XT_RES_*``)
   * - ``cap_arm``, ``cap_link``, ``cap_log2n``, ``cap_log2k``,
       ``cap_log2p``
     - out
     - 1, 3, 4, 2, 2
     - Capture request to xt_ingress
   * - ``cap_abort``
     - out
     - 1
     - Pulse, abandons an armed or running capture
   * - ``cap_start``, ``cap_time``
     - in
     - 1, 48
     - Capture started, and the timestamp of its sample 0
   * - ``cap_half``
     - in
     - 1
     - Channel 1 of the capture complete (lane bank 0 written)
   * - ``cap_done``, ``cap_drop``
     - in
     - 1, 1
     - Capture complete, or dropped because the slot ended
   * - ``bank_owner``
     - out
     - 84
     - Owner port code of bank ``b`` at ``[3b+2:3b]``, registered
   * - ``mem_err_pulse``
     - in
     - 6
     - Blocked access, one bit per port code
   * - ``m_prep_valid``, ``s_prep_ready``
     - out, in
     - 3, 3
     - Descriptor handshake per source
   * - ``m_prep_desc``
     - out
     - 384
     - Descriptor per source
   * - ``s_prep_done``
     - in
     - 3
     - The source's held frame is prepared
   * - ``m_go``, ``m_flush``
     - out
     - 3, 3
     - Start and flush pulses per source
   * - ``job_active``, ``code_cfg_active``
     - out
     - 352, 80
     - Fields and code configuration of the armed or active job
   * - ``cfg_log2p``
     - out
     - 2
     - ``log2 P`` of the job that owns the engine, from its pick until the
       next pick, 0 after reset (to xt_wipe and xt_xmul)
   * - ``s_fr_valid``, ``s_fr_last``
     - in
     - 1, 1
     - Engine input beats (output of xt_frame_mux)
   * - ``s_eng_valid``, ``s_eng_last``
     - in
     - 1, 1
     - Engine output beats
   * - ``s_done_valid``, ``s_done_desc``
     - in
     - 1, 128
     - An X or H frame has been written completely
   * - ``s_cell_valid``, ``s_cell_step``, ``s_cell_bin``, ``s_cell_candidate``
     - in
     - 1, 16, 8, 1
     - Cell result from xt_verify
   * - ``verify_grant``
     - out
     - 1
     - Pulse, xt_verify may use the capture
   * - ``verify_abort``
     - out
     - 1
     - Pulse, software aborted the job during verification
   * - ``verify_clear``
     - out
     - 1
     - Pulse in the cycle after ``cap_done``, clears the verifier before the
       search
   * - ``s_vdone_valid``, ``s_vdone_confirmed``
     - in
     - 1, 1
     - Verification finished, and its outcome
   * - ``s_vdone_chips``, ``s_vdone_frac``, ``s_vdone_segment``,
       ``s_vdone_ns``, ``s_vdone_bin``, ``s_vdone_fcw``, ``s_vdone_metric``
     - in
     - 25, 8, 8, 3, 8, 32, 32
     - Result fields, valid with ``s_vdone_valid``

Job submission
--------------

A submission is checked over two cycles and answered three cycles after
``job_submit``. The job takes the code configuration of its link in the cycle
of ``job_submit``. When several checks fail, the lowest reason code is
reported. An accepted job is stored in the entry of its link, and the link
state becomes queued.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 1
     - ``log2N`` outside 10 to 13
   * - 2
     - F outside 1 to 32
   * - 3
     - ``log2K`` above 2, or ``log2N + log2K`` above 14
   * - 4
     - Nth outside 1 to 4
   * - 5
     - ``C(F, Nth)`` is zero
   * - 6
     - code step zero
   * - 7
     - code step above ``C(F, Nth, P)``, unless 17, 18 or 19 fails
   * - 8
     - Nth = 1 and ``JOB_PEAK_THR`` zero
   * - 9
     - the link state is queued or active
   * - 10
     - zero bins
   * - 11
     - window span zero or above ``CODE_LENGTH``
   * - 12
     - ``CODE_DEGREE`` outside 5 to 25, or ``CODE_LENGTH`` zero
   * - 13
     - ``JOB_EXCL`` of N or more
   * - 14
     - the link is tracked (``trk_tracked``)
   * - 15
     - handoff asked and ``JOB_STEP_FCW`` above ``2^31 >> (log2N + log2K)``
   * - 16
     - excision asked (``JOB_EXCISE[0]``) with a threshold below 0x40
   * - 17
     - ``log2P`` above 2, or ``log2K + log2P`` above 2, or
       ``log2N + log2K + log2P`` above 14
   * - 18
     - P above 1 and Nth of 3 or 4
   * - 19
     - P above 1 and F of ``2P`` or less
   * - 20
     - excision asked with P above 1 and ``(2P + 1) * N`` above 24,576
       (P = 2 with N = 8,192, P = 4 with N of 4,096 or more)

The fold checks come after every earlier check, so a job that fails both
reports the earlier reason. Reason 7 compares the step with
``C(F, Nth, P)``, which exists only for a fold factor that passes 17, 18
and 19, so check 7 is not made when one of those fails.
Reason 5 still judges the pair ``(F, Nth)`` alone, as at P = 1. At P = 1
``C(F, Nth, 1)`` is ``C(F, Nth)``, and every answer is as in release 1.3.
Reason 20 keeps the ``2P + 1`` excision frames of a phase, each a spectrum
and a time frame of ``2N`` words, within the 24 banks outside the capture.

Reason 15 matches the tracker's handoff pass, whose periods are ``N*K/4``
samples long. A step at the limit turns one such period by 1/8 cycle, so the
residual of half a step after refinement turns it by at most 1/16 cycle.
The tracking settings take no part in the check.

A job without excision is checked and answered exactly as in release 1.0,
whatever ``JOB_EXCISE[15:8]`` holds.

A queued job is checked once more when it would activate. If its link has
become tracked, the job ends at once with state 7 and reason 14 in the
result, and the next queued job is considered. At the ports this cannot
happen, because a link with a queued job cannot be handed off, so the unit
testbench drives ``trk_tracked`` to reach it.

Coverage
~~~~~~~~

A true code phase ``p + j*N - d`` (``d`` below ``N``) at the capture start
gives, in each channel, a peak at ``d`` from segment ``j`` and a peak at
``d + N`` that stacks the partial peaks of segments ``j - 1`` (``d`` chips)
and ``j + 1`` (``N - d`` chips). Channel 1 sees segment ``j`` and channel 2
segment ``j + 2``. A peak is full when all ``N`` chips of it come from
existing segments. The coverage ``C(F, Nth)`` is the span of code phases,
starting at the step's window start, over which at least ``Nth`` full peaks
appear for every ``d``. The window of a step starts at ``p - N`` for Nth of 3
or less and at ``p`` for Nth = 4. For F of 3 or less some pairs count one
partial peak as well. Two partial peaks of ``N - d`` and ``d`` chips appear
together at the same position, so the larger one has at least ``N/2`` chips,
and these pairs rely on it. xt_seq computes ``C = G << log2N`` with
``G = F - 2`` for Nth of 3 or less and ``F`` of 3 or more, ``G = F - 4`` for
Nth = 4 and F of 5 or more, ``G = 1`` for (1, 1), (2, 1) and (2, 2), and
``G = 0`` otherwise.

.. list-table:: Coverage C(F, Nth) in chips
   :header-rows: 1

   * - F
     - Nth = 1
     - Nth = 2
     - Nth = 3
     - Nth = 4
     - Peaks relied on
   * - 1
     - N
     - none
     - none
     - none
     - one full peak
   * - 2
     - N
     - N
     - none
     - none
     - Nth = 2 counts the larger partial peak
   * - 3
     - N
     - N
     - N
     - none
     - Nth = 3 counts the larger partial peak
   * - 4
     - 2N
     - 2N
     - 2N
     - none
     - full
   * - 5
     - 3N
     - 3N
     - 3N
     - N
     - full
   * - 6
     - 4N
     - 4N
     - 4N
     - 2N
     - full
   * - 7
     - 5N
     - 5N
     - 5N
     - 3N
     - full
   * - 8
     - 6N
     - 6N
     - 6N
     - 4N
     - full
   * - 9
     - 7N
     - 7N
     - 7N
     - 5N
     - full
   * - 10
     - 8N
     - 8N
     - 8N
     - 6N
     - full
   * - 11
     - 9N
     - 9N
     - 9N
     - 7N
     - full
   * - 12
     - 10N
     - 10N
     - 10N
     - 8N
     - full
   * - 13
     - 11N
     - 11N
     - 11N
     - 9N
     - full
   * - 14
     - 12N
     - 12N
     - 12N
     - 10N
     - full
   * - 15
     - 13N
     - 13N
     - 13N
     - 11N
     - full
   * - 16
     - 14N
     - 14N
     - 14N
     - 12N
     - full
   * - 17
     - 15N
     - 15N
     - 15N
     - 13N
     - full
   * - 18
     - 16N
     - 16N
     - 16N
     - 14N
     - full
   * - 19
     - 17N
     - 17N
     - 17N
     - 15N
     - full
   * - 20
     - 18N
     - 18N
     - 18N
     - 16N
     - full
   * - 21
     - 19N
     - 19N
     - 19N
     - 17N
     - full
   * - 22
     - 20N
     - 20N
     - 20N
     - 18N
     - full
   * - 23
     - 21N
     - 21N
     - 21N
     - 19N
     - full
   * - 24
     - 22N
     - 22N
     - 22N
     - 20N
     - full
   * - 25
     - 23N
     - 23N
     - 23N
     - 21N
     - full
   * - 26
     - 24N
     - 24N
     - 24N
     - 22N
     - full
   * - 27
     - 25N
     - 25N
     - 25N
     - 23N
     - full
   * - 28
     - 26N
     - 26N
     - 26N
     - 24N
     - full
   * - 29
     - 27N
     - 27N
     - 27N
     - 25N
     - full
   * - 30
     - 28N
     - 28N
     - 28N
     - 26N
     - full
   * - 31
     - 29N
     - 29N
     - 29N
     - 27N
     - full
   * - 32
     - 30N
     - 30N
     - 30N
     - 28N
     - full

With folding (P of 2 or 4) channel 2's windows reach segment ``j + 2P``,
so a step covers ``2(P - 1)`` segments fewer. Only Nth of 1 and 2 are
accepted there, and xt_seq computes ``C(F, Nth, P) = (F - 2P) << log2N``
for F above ``2P``. The replica bases and the step count are the same as
for Nth of 3 or less at P = 1.

.. list-table:: Coverage C(F, Nth, P) in chips, Nth = 1 or 2
   :header-rows: 1

   * - F
     - P = 2
     - P = 4
   * - 4 or less
     - none (reason 19)
     - none (reason 19)
   * - 5
     - N
     - none (reason 19)
   * - 6
     - 2N
     - none (reason 19)
   * - 7
     - 3N
     - none (reason 19)
   * - 8
     - 4N
     - none (reason 19)
   * - 9
     - 5N
     - N
   * - 10
     - 6N
     - 2N
   * - 11 to 32
     - ``(F - 4) N``
     - ``(F - 8) N``

Activation
----------

One job is armed or active at a time. When no job is armed or active, no
frame is in flight and every bank owner is none, xt_seq picks the next
queued link after the last one it armed (round robin), copies its job to
``job_active`` and ``code_cfg_active``, gives the capture banks to the
ingress port, and raises ``cap_arm`` with that link. The job becomes active
at ``cap_start``, and ``cap_arm`` falls in the next cycle, whatever follows.
The ingress refuses slot starts for the four cycles after a start beat, long
enough to see ``cap_arm`` fall, so one arming never gives a second
``cap_start`` (xt_ingress, "Capture"). When the job keeps its replicas,
xt_seq computes them while the capture fills (see Frames). If ``cap_drop``
follows, or comes with ``cap_start`` because the slot has a single beat,
xt_seq stops issuing frames, waits until the engine has drained, releases
every bank, and the job goes back to queued with its cursor unchanged. The
next queued link is then armed. At ``cap_done`` the capture banks pass to the
wipe port and the search starts. A job that asks for excision starts its
excision stage earlier, at ``cap_half`` (see Excision).

At ``cap_start`` the window start is moved to the capture:

.. code-block:: text

   e  = cap_time - JOB_REF_TIME            (48 bits, signed)
   W' = (WIN_START + sign(e) * (|e| >> log2K)) mod L

``|e| >> log2K`` is reduced modulo ``L`` one bit per cycle (restoring
shift and subtract, 48 cycles), and every later sum is reduced by one
conditional subtraction of ``L``. ``JOB_STEP``, ``JOB_WIN_START`` and the
offset ``N`` are reduced modulo ``L`` at arming the same way. These three
reductions end 144 cycles after the pick, and the reduction of ``e`` starts
at the later of that cycle and ``cap_start``. The setup is ready 56 cycles
after that start, and the first replica starts 5 cycles later. A
capture that starts less than 144 cycles after the pick (a slot whose first
beat reaches the port less than 140 cycles after it) therefore delays the
job by the difference, at most 139 cycles. A capture at 40 MS/s hides the
delay behind its own length, but at one sample per cycle it lengthens the
first bin.

Excision
--------

A job with ``JOB_EXCISE[0]`` set cleans its capture before the first cell.
At ``cap_half`` channel 1 (lane bank 0 of each lane) passes to the wipe port
and the stage ``xt_seq_excise`` starts while channel 2 is still captured. At
``cap_done`` channel 2 passes to the wipe as well, the stage sees
``cap_complete`` high, and the state machine moves to ``S_EXCISE`` and waits
for the stage's ``done``. The stage runs the passes of the excision unit in
the order of its specification. Its replicas are not computed while the
capture fills, because the frame buffers of excision take their banks, so
they are computed when the search starts.

The stage sends one start command with the job's ``N``, ``K`` and threshold,
then issues the ``3K`` forward frames through the wipe (prepare, then ``go``
at least ``N`` cycles apart) in the order ``(0..K-1, 0)``, ``(0..K-1, 1)``,
``(0..K-1, 2)``. The frames 0 read channel 1 only and are issued from the
start. The frames 1 and 2, and their prepare requests, wait for
``cap_complete``. Each frame carries kind ``XT_KIND_E``, no carrier word, the
phase, the frame number in ``step[1:0]`` and its buffer base
``0x2000 + (3i + f)*max(N, 4096)`` in ``wbase``. The scan of a frame is
commanded once xt_specwr reports its spectrum written. When every scan has
ended, the inverse frames are commanded in the order ``(i, 0..2)`` for
``i = 0..K-1``, and the pack pass of a phase once its three time frames are
written. One command is offered at a time, a pack pass ahead of an inverse
frame ahead of a scan. The stage is done with the ``K``-th pack pass.

Channel 1 belongs to the wipe from ``cap_half`` and channel 2 from
``cap_done``. Both then stay with the wipe until every scan has ended, go to
the ingress port, whose write channel the pack pass uses, until the stage is
done, and then to the wipe again. Without excision the two capture banks
always move together. Bank ``2 + t`` of each lane (banks
``2 + 2t`` and ``3 + 2t`` when N is 8,192) holds frame ``t = 3i + f``. It
belongs to the engine from the ``go`` of its forward frame until xt_specwr
reports the frame written, to the product port until the last input beat of
its inverse frame, to the engine until that frame is written, and to the
product port again. Unused frame banks have no owner. Ownership changes only
at these frame boundaries.

While the stage has frames in flight, the frame walker sees no engine input
or output beat and no excision write, so its counters stay clear.

Excision is part of the activation's first cell, and the budget is checked
at cell boundaries only, so no budget stop falls inside it. An abort or a
memory error in ``S_EXCISE`` stops the stage: no further frame or command is
issued, the stage waits until no frame is half way into the engine, flushes
the wipe and the excision unit, waits until every issued frame has been
written, and the job then ends through ``S_STOP`` with state 5 or 6. The
stage can also be running during the capture, after ``cap_half``. An abort
or a memory error there raises ``cap_abort`` and stops the stage in the same
way, and so does ``cap_drop``, which then ends the activation as a drop
exactly as without excision (the job stays queued with its cursor
unchanged). A capture dropped before ``cap_half`` never reaches the stage. A
resumed job takes a new capture and cleans it again.

The result of a job whose last activation completed the stage carries
``XT_RES_EXC_ON``, the shift and the largest zeroed count of that
activation, latched when the stage is done. Every other result carries
zeros there.

The stage's moves are proved on ``xt_seq_excise`` alone by the formal proof
``seq_excise`` (``make formal``, ``doc/formal.rst``). It shows for every job
size that a frame buffer belongs to the engine exactly between the frame
boundaries above and never while a scan, inverse read or pack pass reads it,
that the passes come in the order above, that the capture goes to the ingress
port only after every forward frame has passed the engine input and stays
there until the stage is idle, that the frames 1 and 2 wait for
``cap_complete``, that a waiting preparation is withdrawn only after a stop,
and that after a stop no frame or command is issued and the stage becomes
idle with every owner clear. It assumes only what the
neighbours guarantee: a start with the stage idle and a job size held
during the activation, ``cap_complete`` held once it is high, the wipe's
prepare protocol, written frames reported in order after their last input
beat, and scan and pack ends only for issued passes. The checker
``dv/sva/xt_seq_excise_sva.sv`` holds the properties and asserts the same
assumptions in every simulation that binds it.

Search grid
-----------

The job has ``S`` code steps and ``JOB_BINS`` bins. Step ``s`` (0 to ``S-1``)
searches the chips ``[W' + s*STEP, W' + (s+1)*STEP)`` of the window, and its
replica base is::

   p_s = (W' + N + s*STEP) mod L      (Nth of 3 or less)
   p_s = (W' + s*STEP) mod L          (Nth = 4)

Step ``s`` is the last when ``(s+1)*STEP >= JOB_WIN_SPAN``, which xt_seq
finds by accumulating ``STEP``. A folded job has the same bases, with
``C(F, Nth, P)`` as the bound on ``STEP``. Its fused peak adds ``P*N*K``
consecutive samples, so you should set ``JOB_STEP_FCW`` to at most
``1/(2*P*N*K)`` cycles per sample (``2^31 >> (log2P + log2N + log2K)``),
which takes P times as many bins as at P = 1 for the same Doppler range.
xt_seq does not check this. Bin number ``k`` (0 to ``JOB_BINS-1``) is
searched in the order 0, +1, -1, +2, -2 and so on, and its carrier word is
``JOB_CENTER_FCW + bin*JOB_STEP_FCW`` modulo ``2^32``, accumulated one bin at
a time. A cell is one (bin, step) pair. Cells are searched bin by bin, and
every step of a bin before the next bin.

Frames
~~~~~~

For each bin xt_seq starts these frames, each of ``2N`` points and ``N``
cycles, in this order::

   X(0,0..K-1), X(1,0..K-1), [H0], [H1], Y0(0), Y1(0), [H2], Y0(1), Y1(1),
   [H3], ..., Y0(S-1), Y1(S-1)

A folded job (P of 2 or 4) starts ``2KP`` X frames per bin instead of
``2K``: ``X(0, u)`` for ``u = 0..KP-1`` and then ``X(1, u)``, where the term
``u = pK + i`` is window ``p`` of phase ``i``. The rest of the bin is
unchanged, and every product frame reads the ``KP`` spectra of its channel.

Before ``Y0(s)`` it issues ``H(s)`` and then ``H(s+1)`` (when ``s+1`` is
below ``S``) if that replica is neither held valid in its slot nor already
issued. When the replica is not kept, every bin therefore computes every H.

When the replica is kept, the H frames do not depend on the capture, so
xt_seq issues ``H(0)``, ``H(1)`` and so on up to ``H(S-1)`` from
``cap_start`` on, once ``W'`` is known (about 60 cycles), while the engine
would otherwise be idle. These frames carry the bin and carrier word of the
activation's first cell. During the capture at most one H descriptor waits
in the queue, so when ``cap_done`` arrives the X frames follow the frame
being issued within one frame time. The walk then starts at ``X(0,0)`` of
the first bin, and any H frame not yet issued comes in its place in the
order above. A capture of 16,384 samples at 40 MS/s lasts about 218,000
cycles, which covers every kept replica. A shorter capture (as in
simulation) leaves the later H frames to the first bin. With the replica
kept, H frames thus appear during the capture, in the first bin only for
those the capture did not cover, and again for any replica that a candidate
stopped before it was written.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Field
     - X(c, i)
     - H(s)
     - Yc(s)
   * - kind, chan, phase
     - 0, ``c``, ``i``
     - 1, 0, 0
     - 2, ``c``, 0
   * - window (``[53:52]``)
     - ``p``, 0 at P = 1
     - as hbase
     - as hbase
   * - log2n, log2k
     - job
     - job
     - job
   * - inverse
     - 0
     - 0
     - 1
   * - step
     - step of the first cell of the bin
     - ``s``
     - ``s``
   * - bin, fcw
     - bin and its carrier word
     - bin and its carrier word
     - bin and its carrier word
   * - wbase
     - spectrum base of ``(c, u)``
     - slot base
     - 0
   * - hbase
     - 0
     - 0
     - slot base
   * - code_base
     - 0
     - ``p_s``
     - ``p_s``
   * - tag
     - link
     - link
     - link

The step and bin fields hold the low 16 and 8 bits. A replica of step ``s``
goes to slot ``s`` when the replica is kept and to slot ``s mod 2``
otherwise. The window shares bits ``[53:52]`` with hbase, which X frames
otherwise leave at 0. The spectrum bases are, in lane words, with
``B = max(N, 4096)``:

.. code-block:: text

   P = 1:        X(c, i) = 0x2000 + i*(0x8000 >> log2K) + c*(0x4000 >> log2K)
   P above 1:    X(c, u) = 0x2000 + (c*K*P + u)*B
   slot s:       0xE000 - (s + 1)*B

Timing of ``go``
~~~~~~~~~~~~~~~~

xt_seq keeps up to four issued descriptors. Each goes to its source as soon
as the source is ready, so a source prepares its next frame while the current
one streams. The oldest descriptor gets ``go`` when its source shows
``prep_done``, at least ``N`` cycles have passed since the previous ``go``,
and, for a Y frame, every spectrum and the replica it reads have been written
completely (``s_done_valid`` for each of them since they were last issued).
That wait is the only stall. With prepared sources and written inputs, ``go``
pulses are exactly ``N`` cycles apart.

Descriptor handover
~~~~~~~~~~~~~~~~~~~

A source takes a descriptor in a cycle in which its ``m_prep_valid`` and
``s_prep_ready`` are both high. Until then the descriptor stays offered and
unchanged, with one exception. A stop of the search (see Decision) drops the
walker's queued descriptors, and a stop of the excision stage withdraws its
waiting preparation, so a descriptor that waits can fall without a
handshake, one cycle after the walker's stop or two cycles after the
stage's. From the cycle in which ``m_prep_valid`` falls that way up to and
including the cycle of the next ``m_flush`` pulse of that source, xt_seq
offers the source no descriptor and pulses no ``go`` to it. The flush then
empties the source's holding register.

The sequencer checker asserts this rule at the ports of xt_seq, from the
stop pulses of the walker and the stage, and the checkers of xt_wipe and
xt_xmul assert it at their own ports, where the window runs from the
withdrawal to the flush.

Buffers and ownership
---------------------

The bank map follows the shared memory regions. The capture uses lane
banks 0 (channel 1) and 1 (channel 2) at every N, K and P. Each spectrum and
replica slot uses the banks of its base address, one bank each, two when N
is 8,192. The replica is kept when its ``S`` slots end at or above the bank
after the last spectrum. Each lane-0 bank ``b`` and its lane-1 twin
``b + 14`` always have the same owner.

At P = 1 the map is that of release 1.3. A folded job packs its ``2KP``
spectra from bank 2 with no gaps, so the terms of one channel sit in
different banks and xt_xmul reads them in one cycle. The slots then take the
banks down from bank 13 to the bank after the last spectrum. The table gives
the slots of each folded size. The replica is kept when ``S`` is at most the
slot count, and otherwise two slots are used in turn.

.. list-table:: Banks of a folded job (lane banks, each lane alike)
   :header-rows: 1

   * - K*P, N
     - Spectra
     - Slots
   * - 2, up to 4,096
     - 2 to 5
     - 8, banks 13 down to 6
   * - 2, 8,192
     - 2 to 9
     - 2, banks 13 and 12, 11 and 10
   * - 4, up to 4,096
     - 2 to 9
     - 4, banks 13 down to 10

A job with excision uses bank ``2 + t`` (``2 + 2t`` and ``3 + 2t`` at
N = 8,192) for excision frame ``t`` as described above, with ``2P + 1``
frames per phase, ``(2P + 1) K`` in all (at most 10 at a legal folded size).

.. list-table::
   :header-rows: 1

   * - Banks
     - Owner
   * - capture, channel 1 (lane bank 0)
     - ingress from arming to ``cap_done``, then wipe until the job leaves
       the engine. With excision the wipe takes it at ``cap_half``, and the
       ingress has it back for the pack writes (see Excision).
   * - capture, channel 2 (lane bank 1)
     - ingress from arming to ``cap_done``, then as channel 1
   * - spectrum or slot
     - engine output while a frame that writes it is issued and not yet
       written and no issued frame still reads it, product otherwise while
       the job is active
   * - any other bank, or no job
     - none

A frame that writes a buffer can be issued while the product frames that
read it are still streaming. Its bank passes to the engine output at the
last input beat of the last such reader, which comes before the writer's
first output beat because the engine latency is longer than a frame. A
written buffer is marked valid at ``s_done_valid`` and invalid at the
``go`` of its next writer. Valid marks are cleared when a job is armed.

Decision
--------

xt_verify reports one result per cell in the issue order. A result without
a candidate marks its cell visited. A candidate stops ``go``, drops the
queued descriptors, waits until every issued frame has left the engine
input, pulses ``m_flush`` to all sources, waits until every frame has left
the engine and every X and H frame has been written, and pulses
``verify_grant``. Cell results that arrive after the candidate are ignored.
``s_vdone_valid`` with ``s_vdone_confirmed`` ends the job as detected.
A detection whose job asks for tracking handoff (``JOB_CTRL[24]``) pulses
``ho_valid`` with the handoff command together with the result, and the
capture banks pass from the wipe port to the tracker port instead of being
released. They stay there until the tracker pulses ``ho_done`` after its
pass, so a queued job waits for them as for any bank that is not free. A false alarm
marks the candidate's cell visited, and the search resumes at the next cell
by issuing the X frames of its bin again. Every pass therefore visits each
cell exactly once.

Budget, abort and errors
~~~~~~~~~~~~~~~~~~~~~~~~

The activation cycle counter starts at ``cap_start``. The budget is checked
each time a cell is visited. When ``JOB_BUDGET`` is not zero and the counter
has reached it, the search stops as for a candidate, the job keeps its next
unvisited cell, releases its banks and goes back to the queue, and a later
activation resumes at that cell on a fresh capture with ``W'`` moved by the
elapsed time. Each activation therefore completes at least one cell. When the
last cell of the last bin is visited, the job ends as not found.

``job_abort`` for a queued job ends it at once. The abort is judged on the
link's state in its own cycle, which is the state being written when the
sequencer writes that link's state in the same cycle. Each link has a
pending-abort bit, and the pending aborts are emitted one at a time, lowest
link first. An emit waits while the state machine writes a state or ends a
job, and in the cycle after any result, and ``S_END`` in turn waits out the
cycle after an emit, so results never come in consecutive cycles. Aborts in
consecutive cycles are therefore all kept, and a repeated abort gives no
second result. No job is picked while any abort is pending. A picked job counts as armed
from the cycle after its pick, one cycle before ``cap_arm`` rises. For the
armed or active job it pulses ``cap_abort`` (armed or capturing) or
``verify_abort`` (verifying) and then waits 64 cycles, or it stops the search
and waits until the engine has drained, and ends the job as aborted. During the capture it
does both, because H frames may be in flight. A ``cap_start`` in the cycle of
``cap_abort`` belongs to a capture that the abort cancels, and xt_seq ignores it. A ``mem_err_pulse`` bit of the ingress, wipe, engine
output or product port while a job is armed or active ends that job the same
way with the error state.

xt_top flushes both the verifier and the wipe with ``verify_abort``. The
wipe then stops the verify stream and its reads of the capture from the
cycle after the pulse, so none is left when the 64 cycles end and the
capture banks are released. The grant comes only after the search has been
flushed and has drained, so the wipe holds no search frame that this flush
could drop.

A job can end between a candidate and its grant: an abort or an error while
the search stops or drains with a candidate, or a candidate that arrives
from frames still in flight after the search stopped for the budget or for
an abort. The verifier still holds that candidate and ignores every later
peak result, so the next search would receive no cell result. To avoid
this, xt_seq pulses ``verify_clear`` when the capture ends, and xt_top
flushes the verifier with it as with ``verify_abort``. Every activation starts
with a capture, and the last cell result of an earlier search arrives at
most about 180 cycles after its last engine beat (138 in xt_peak and 40 in
xt_verify), well before the ``2(P+1)*N*K`` beats of the next capture end.

Results
~~~~~~~

Every end of a job pulses ``res_valid`` and sets the link state. Fields that
an outcome does not produce are zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - link, state
     - the job's link, ``XT_JSTATE_*``
   * - ns, segment, bin, fcw, chips, frac, metric
     - from ``s_vdone_*`` when detected
   * - time
     - ``cap_time`` of the activation that ends the job, 0 when the job
       ends while it is queued or armed
   * - cycles
     - cycles from that ``cap_start`` to ``res_valid``, 0 when the job ends
       while it is queued or armed

Search rate
~~~~~~~~~~~

A bin costs ``(2KP + 2S) * N`` cycles with the replica kept, and
``(2KP + 3S) * N`` cycles otherwise, plus one stall at the start of the bin.
At P = 1 these are ``(2K + 2S) * N`` and ``(2K + 3S) * N``. A bin covers
``S`` steps of ``STEP`` chips each, at most ``C(F, Nth, P)``, so
``S * STEP`` chips or the window span where that is less.
The last X frame of the bin is followed by ``Y0(0)`` and ``Y1(0)``, so the
products wait until their spectra have been written. For every K the stall
adds up to the time from ``go`` of an X frame to its done pulse, less
``2N``. That time is the engine latency
(``M/2 + 6 log2(M) - 3`` cycles, see the xt_fft page), plus ``N`` output
beats, the 17 cycles from ``go`` to the engine input, the writer delay and
about 6 cycles of pipeline. Note that moving the next bin's X frames ahead
of ``Y1(S-1)`` does not shorten this stall, because the spectrum written last
is then read by ``Y1(0)`` one frame after ``Y0(0)``. Only a product order that
separates ``Y0(0)`` and ``Y1(0)`` by more frames, or a second set of spectrum
buffers, would hide it.

The unit testbench measures the rate with an engine of the xt_fft latency
(4,171 cycles at 8,192 points), a writer that reports 12 cycles after the
last output beat, and captures that last as long as 16,384 samples at
40 MS/s (218,317 cycles), at N = 4,096, F = 10, K = 1 and L = 131,071. The
first bin runs from ``cap_done`` to ``go`` of the second bin's first frame.
A one-bin job runs from ``cap_done`` to ``res_valid``. A split pass is six
bins with a budget that allows two bins per activation, measured from each
``cap_done`` to the last visited cell of the activation and to the release
of its banks, and divided by the six bins. Every figure is in cycles per bin.

.. list-table::
   :header-rows: 1

   * - Figure
     - Nth = 2 (S = 4)
     - Nth = 4 (S = 6)
   * - First bin
     - 41,099
     - 57,483
   * - Later bins
     - 41,071
     - 57,455
   * - One-bin job
     - 45,326
     - 61,710
   * - Split pass, to the last visit
     - 43,194
     - 59,578
   * - Split pass, to the bank release
     - 45,921
     - 62,305

Every figure is below 64,000 cycles per bin. A one-bin job and a split pass
also pay the latency of their last product frame, because the result of a
cell arrives only after the engine has transformed it. With a slower engine
of ``2N + 100`` cycles (8,292 at 8,192 points) the first and later bins at
Nth = 4 take 61,604 and 61,576 cycles, but a one-bin job takes 69,952 and
the split pass 65,760 to the last visit, which is above the target.

The fold factor changes the figures as follows, at N = 4,096, F = 10,
K = 1, Nth = 2, ``L`` = 131,071, a step of ``C(F, Nth, P)`` and a window of
the whole code. The capture is ``2(P + 1) N K`` samples, 327,476 cycles at
P = 2 and 545,792 at P = 4 at 40 MS/s.

.. list-table::
   :header-rows: 1

   * - Figure
     - P = 1
     - P = 2
     - P = 4
   * - ``C(F, Nth, P)``, chips per step
     - 32,768
     - 24,576
     - 8,192
   * - S, slots, replica
     - 4, 7, kept
     - 6, 8, kept
     - 16, 4, not kept
   * - Chips covered per bin (``S * C`` up to the window)
     - 131,071
     - 131,071
     - 131,071
   * - Formula, cycles per bin
     - ``(2 + 8) N`` = 40,960
     - ``(4 + 12) N`` = 65,536
     - ``(8 + 48) N`` = 229,376
   * - Measured later bins
     - 41,071
     - 65,647
     - 229,487

The measured rows come from the unit tests ``seq_rate_nth2``,
``seq_rate_p2`` and ``seq_rate_p4`` (``python3 dv/run_tests.py --filter
'^seq_rate'``) with the engine and writer above. The stall is 111 cycles
at every P, because only the last X frame of the bin holds up ``Y1(0)``.
The folded tests check that every later bin is exactly as long as the
second and lies between the formula and the formula plus N. Each bin
covers the whole code at every P, so a folded bin costs 1.6 and 5.6 times
as much as at P = 1, and P times as many bins are needed for the same
Doppler range (see Search grid).

xt_frame_mux
------------

xt_frame_mux ORs the frame outputs of the three sources (each is zero when
not valid) into one registered stream, so the engine sees every beat one
cycle after the source drives it. Its checker asserts that at most one
source is valid in a cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_fr_valid``, ``s_fr_first``, ``s_fr_last``
     - in
     - 3 each
     - Beat flags per source
   * - ``s_fr_data0``, ``s_fr_data1``
     - in
     - 96 each
     - Samples per source, source ``k`` at ``[32k+31:32k]``
   * - ``s_fr_desc``
     - in
     - 384
     - Descriptor per source
   * - ``s_fr_exp``
     - in
     - 24
     - Exponent per source
   * - ``m_fr_valid``, ``m_fr_first``, ``m_fr_last``, ``m_fr_data0``,
       ``m_fr_data1``, ``m_fr_desc``, ``m_fr_exp``
     - out
     - 1, 1, 1, 32, 32, 128, 8
     - Merged stream to the engine
