xt_verify
=========

xt_verify turns the peak results of a search cell into a detection decision
and, for a candidate, into a verified code phase and bin. It pairs the two Y
frame results of a cell (channel 0, then channel 1), counts the agreeing
peak positions, and reports each cell to the sequencer. When a cell is a
candidate, the sequencer grants the verifier the wipe's verify port, and the
verifier correlates the stored capture against the code at every candidate
phase with eight time-domain correlators, picks the strongest, compares it
with the confirmation threshold, and refines the winner in bin and in
sample offset.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``xt_verify``
     - Top level, connects the modules below
   * - ``xt_verify_decide``
     - Cell pairing, agreement groups, group order and segment ranges
   * - ``xt_verify_ctrl``
     - Pass sequencing, candidate phases, jump requests, winner and
       refinement choice, result
   * - ``xt_verify_corr``
     - One correlator with its own code generator (eight instances)
   * - ``xt_verify_modl``
     - Serial reduction modulo ``L``
   * - ``xt_verify_frac``
     - Fraction quotient by shift and subtract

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
     - Clear: drop the stored channel 0 result, a candidate waiting for
       its grant, and any verification without ``m_vdone_valid``
   * - ``job``
     - in
     - 352
     - Active job (``XT_JOB_*`` fields)
   * - ``code_cfg``
     - in
     - 80
     - Code configuration of the job's link, used through a register copy
       one cycle behind (stable from job start)
   * - ``s_pk_valid``
     - in
     - 1
     - Peak result pulse from xt_peak
   * - ``s_pk_desc``
     - in
     - 128
     - Descriptor of the Y frame
   * - ``s_pk_pos0``, ``s_pk_val0``, ``s_pk_pass0``
     - in
     - 14, 33, 1
     - First peak
   * - ``s_pk_pos1``, ``s_pk_val1``, ``s_pk_pass1``
     - in
     - 14, 33, 1
     - Second peak
   * - ``s_pk_sum``
     - in
     - 48
     - Sum of ``|y|^2`` (not used)
   * - ``s_pk_exp``
     - in
     - 8
     - Frame exponent
   * - ``m_cell_valid``
     - out
     - 1
     - One-cycle pulse per paired cell
   * - ``m_cell_step``, ``m_cell_bin``
     - out
     - 16, 8
     - Step and bin of the cell
   * - ``m_cell_candidate``
     - out
     - 1
     - The cell has at least one group to verify
   * - ``verify_grant``
     - in
     - 1
     - Pulse: the verifier owns the wipe's verify port from now on
   * - ``m_vcmd_valid``, ``m_vcmd_ready``
     - out, in
     - 1
     - Verify pass command to xt_wipe
   * - ``m_vcmd_fcw``
     - out
     - 32
     - Carrier word of the pass
   * - ``m_vcmd_log2n``, ``m_vcmd_log2k``, ``m_vcmd_log2p``
     - out
     - 4, 2, 2
     - Capture size of the job (``JOB_LOG2N``, ``JOB_LOG2K``,
       ``JOB_LOG2P``)
   * - ``s_vs_valid``, ``s_vs_first``, ``s_vs_last``
     - in
     - 1
     - Wiped capture stream
   * - ``s_vs_data0``, ``s_vs_data1``
     - in
     - 32
     - Samples ``index`` and ``index + 1``, I ``[31:16]``, Q ``[15:0]``
   * - ``s_vs_index``
     - in
     - 16
     - Capture sample index of ``data0``
   * - ``m_jreq_valid``, ``m_jreq_ready``
     - out, in
     - 1
     - Jump request (client 1 of the jump engine)
   * - ``m_jreq_cfg``, ``m_jreq_phase``
     - out
     - 80, 25
     - Code configuration and target phase
   * - ``s_jresp_valid``
     - in
     - 1
     - Jump response pulse
   * - ``s_jresp_state``, ``s_jresp_phase``
     - in
     - 25, 25
     - LFSR state and reduced phase
   * - ``m_vdone_valid``
     - out
     - 1
     - Verification of the cell finished (pulse)
   * - ``m_vdone_confirmed``
     - out
     - 1
     - A candidate was confirmed
   * - ``m_vdone_chips``, ``m_vdone_frac``
     - out
     - 25, 8
     - Code phase at the capture timestamp, whole chips and 1/256 chip
   * - ``m_vdone_segment``
     - out
     - 8
     - Segment ``j`` of the winner, signed
   * - ``m_vdone_ns``
     - out
     - 3
     - ``Ns`` of the group
   * - ``m_vdone_bin``, ``m_vdone_fcw``
     - out
     - 8, 32
     - Bin index and carrier word of the refined winner
   * - ``m_vdone_metric``
     - out
     - 32
     - Metric of the winner at segment resolution

The outputs of ``m_cell_*`` and ``m_vdone_*`` hold their values until the
next pulse. ``N`` = ``2^JOB_LOG2N``, ``K`` = ``2^JOB_LOG2K``, ``P`` =
``2^JOB_LOG2P``, ``F`` = ``JOB_F``, ``Nth`` = ``JOB_NTH`` and ``L`` =
``code_cfg`` length throughout.

Cell decision
-------------

A result whose descriptor has ``chan`` = 0 is stored. A result with
``chan`` = 1 whose step and bin match the stored one completes a cell, and
the stored result is cleared. A channel 1 result without a matching stored
result, and any result that arrives while a candidate is waiting for its
grant or being verified, is ignored. ``m_cell_valid`` pulses within 40
cycles of the completing result, with the step and bin of the cell.

A candidate waits for its grant until ``flush``. In xt_top, ``flush`` is
pulsed when the sequencer aborts a verification and at the end of every
capture, so a candidate whose job ended before the grant is dropped before
the next search.

The four peaks of a cell are numbered 0 to 3: channel 0 first peak, channel
0 second peak, channel 1 first peak, channel 1 second peak. Only peaks whose
pass bit is set are kept. The strength of a peak is its true power
``val * 4^exp``, compared exactly across channels. Of two peaks of equal
strength the one with the lower peak number counts as stronger, so the
strength order is total. Two kept peaks at positions ``a`` and ``b`` agree
when their circular distance modulo ``N`` is at most one position, which
is one chip at every ``K``::

    t = (a - b) mod N
    agree = min(t, N - t) <= 1

This takes in a correlation peak that a code delay near half a chip (at
``K = 1``) or a delay off the chip grid (at ``K`` of 2 and 4) has split over
two adjacent positions. A kept peak agrees with itself.

Groups are formed around each kept peak. The group of kept peak ``i`` is the
set of kept peaks that agree with ``i`` (``i`` included), and ``i`` is its
defining peak. Agreement is not transitive (positions 5 and 7 both agree
with 6 but not with each other), so groups may overlap, and one peak can be
a member of several groups. Groups with identical member sets count once,
and the lowest defining peak number among them defines that group, so a cell
has at most four distinct groups. The result does not depend on the order
in which the peaks are examined. Of a group you take:

* ``Ns``, the number of its members (1 to 4), counted as described under
  folded jobs below;
* the leader, its strongest member;
* ``d`` = leader position mod ``N``;
* the segment range, below.

A group is verified when ``Ns >= Nth`` and its segment range is not empty.
The cell is a candidate when at least one group is verified. ``Ns`` of the
cell is the largest ``Ns`` of its distinct groups, verified or not.

Folded jobs
~~~~~~~~~~~

When ``P`` is above 1 the windows of a channel overlap by ``N`` samples, so
noise alone correlates a channel's lags ``tau`` and ``tau + N`` and often
places its two peaks ``N`` apart. Such a pair must not count as two
agreeing peaks. At ``P`` of 2 and 4, a group that holds both peaks of one
channel counts them as one member unless the two positions ``a`` and ``b``
are adjacent, that is::

    u = (a - b) mod 2N
    adjacent = min(u, 2N - u) <= 1

Each channel is handled alone, so a group holding all four peaks at ``d``
and ``d + N`` has ``Ns = 2``. Agreement at offset ``N`` therefore counts
only across channels. Membership, the leader, ``d``, the segment range,
duplicate groups and the group order are formed from the members exactly
as above, and only ``Ns`` changes. The queue accepts only ``Nth`` of 1 and
2 with ``P`` above 1. At ``P = 1`` both peaks of a channel count as before.

Full and partial peaks
~~~~~~~~~~~~~~~~~~~~~~

The replica of a step with base ``p`` folds segments ``0`` to ``F - 1``.
If the code phase at the capture start is ``p + j*N - d`` with
``0 <= d < N``, channel 0 shows the full peak of segment ``j`` at position
``d`` and, at ``d + N``, the partial peaks of segments ``j + 1`` (weight
``N - d``) and ``j - 1`` (weight ``d``), which stack to a full peak when both
exist. Channel 1 starts ``2N`` chips later and shows segment ``j + 2`` at
``d`` and segments ``j + 3`` and ``j + 1`` at ``d + N``. A position below
``N`` is therefore a full peak and a position of ``N`` or more is two
stacked partial peaks or one partial peak. With ``P`` above 1, window
``p`` of a channel shows segment ``j + p`` at the same positions, and
channel 1 starts ``(P+1)*N`` chips later, so its windows show segments
``j + P + 1`` to ``j + 2P`` at ``d`` and their neighbours at ``d + N``.
From the position alone you cannot tell which segment matched, and when ``Nth`` is 1 or 2 or the
agreeing peaks are at relative position 0 you also cannot tell whether a
peak is full or partial. A partial peak near position ``2N`` can also be
split by a fractional delay across the wrap of the frame, so that part of it
shows at position 0 .. ``K - 1``. A position below ``K`` is therefore
treated like a position of ``N`` or more. The verifier resolves all this by
letting each member bound the segment ``j``:

.. list-table::
   :header-rows: 1

   * - Member
     - Segment range
   * - channel 0, position ``K`` to ``N - 1``
     - ``0 .. F-1``
   * - channel 0, position below ``K`` or ``N`` or more
     - ``-1 .. F``
   * - channel 1, position ``K`` to ``N - 1``
     - ``-2 .. F-3``
   * - channel 1, position below ``K`` or ``N`` or more
     - ``-3 .. F-2``

A member at position ``x`` reads the code phase as ``p + j*N - e`` with
``e = x mod N``, and the table bounds ``j`` for that reading. Members of a
group can lie on either side of the wrap of ``x mod N`` (positions ``N - 1``
and ``N``, or ``2N - 1`` and 0), and there the same code phase has a segment
index one apart. Each member's range is therefore shifted into the leader's
reading by ``s`` before it is used::

    s = +1   when d - e >  N/2
    s = -1   when d - e < -N/2
    s =  0   otherwise

where ``d`` and ``e`` are plain integers from 0 to ``N - 1``. The member
bounds ``j`` to ``lo + s .. hi + s``, with ``lo .. hi`` its row of the
table. The leader has ``s = 0``. The group's segment range ``jlo .. jhi``
is the intersection of the shifted ranges of its members and of
``-1 .. F``, and is empty when ``jlo > jhi``. The candidates of the group
are the phases ``(p + j*N - d) mod L`` for ``j`` from ``jlo`` to ``jhi``,
in increasing ``j``, where ``p`` is ``code_base`` of the channel 0
descriptor. The time-domain correlator then settles between them. With four
agreeing peaks at ``F = 10`` and no wrap the range is ``0 .. 7`` (8
candidates); a single channel 0 peak at ``N`` or above gives the full
``-1 .. F`` (``F + 2`` candidates).

The table and the range ``-1 .. F`` hold for every ``P``. A step of a
folded job covers ``C(F, Nth, P) = (F - 2P)*N`` chips, which are the phases
``p + j*N - d`` with ``j`` from 0 to ``F - 2P - 1``. There every window of
both channels meets a segment of the replica, and the peaks fall at the
same positions ``d`` and ``d + N`` as at ``P = 1``. These ``j`` are a
subset of the ``0 .. F - 3`` that the table was built for at ``P = 1``,
and of ``-1 .. F``, so every covered phase stays among the candidates of
its group. A phase outside the coverage that some windows still meet can
also give a peak and a candidate range that misses it. Such a phase is
covered by a neighbouring step, where it gives the full fold.

As an example at ``F = 10``, a channel 0
first peak at ``N - 1`` (the leader, ``d = N - 1``) and a channel 0 second
peak at ``N`` (``e = 0``, ``s = +1``, row ``-1 .. 10`` shifted to
``0 .. 11``) give the range ``0 .. 9``. With ``K = 1``, the same leader and
a channel 0 second peak at position 0 instead (``e = 0``, ``s = +1``, row
``-1 .. 10`` because 0 is below ``K``) give the same range.

Group order
~~~~~~~~~~~

Verified groups are taken one at a time, in order of larger ``Ns`` first,
then stronger leader (which already separates leaders by peak number, so a
different leader always decides), then lower defining peak number. Two
distinct groups can share ``d`` and segment range, and each is then
verified in its turn. The cell ends when a group is confirmed or every
verified group has failed.

Verification passes
-------------------

A pass streams the whole capture once through xt_wipe at one carrier word,
``2*(P+1)*N*K`` samples at two per cycle, and runs up to eight correlators
on it. The stream must hold the capture samples ``s`` in increasing order,
which is their order in time from the capture start, with ``s_vs_index``
giving the ``s`` of ``data0`` and ``s_vs_last`` on the last beat.
Correlator ``c`` of a pass has a start phase ``q_c`` (chips, ``0 .. L-1``)
and a sample offset ``o_c``, and multiplies capture sample ``s`` by chip
``a((q_c + floor((s + o_c') / K)) mod L)`` with ``o_c' = o_c mod K`` and the
start phase already holding ``floor(o_c / K)``. Chip value 0 counts ``+1``
and 1 counts ``-1``.

Each correlator sums over sub-blocks of ``N*K`` consecutive samples
(sub-block ``b`` holds samples ``b*N*K`` to ``(b+1)*N*K - 1``, ``P + 1`` per
channel and ``2*(P+1)`` per capture) and estimates the magnitude of each
sub-block sum by shifts and adds::

    AI(b)  = sum over s in b of I(s) * c(s)
    AQ(b)  = sum over s in b of Q(s) * c(s)
    hi     = max(|AI(b)|, |AQ(b)|)
    lo     = min(|AI(b)|, |AQ(b)|)
    mag(b) = max(hi, hi - floor(hi/8) + floor(lo/2))
    metric = sum over b < 2*(P+1) of mag(b)

``I(s)`` and ``Q(s)`` are the 16-bit two's complement components that xt_wipe
delivers, so the metric is in units of the wipe output's least significant
bit. ``mag(b)`` lies between 0.970 and 1.008 times the true magnitude
``sqrt(AI(b)^2 + AQ(b)^2)`` (before the floors) at every carrier phase. The
metric is an unsigned 32-bit value that saturates at ``2^32 - 1``. The same
metric is used for segment resolution and for refinement. A data
transition inside a sub-block can only reduce that sub-block's term. For a
clean signal of complex amplitude ``r`` LSB per sample (``r`` =
``sqrt(A_I^2 + A_Q^2)``) and phase error below a sample, the true
candidate's metric is about ``2*(P+1)*N*K*r``, whatever the carrier phase. A
wrong phase gives a metric of about ``2.5*(P+1)*sqrt(N*K)*sigma``, with
``sigma`` the rms of one component of a sample. Set ``JOB_CONF_THR`` in the
same units, so a job that moves to a larger ``P`` needs a threshold scaled
by about ``(P+1)/2``.

Segment resolution
~~~~~~~~~~~~~~~~~~

The candidates of a group go into passes of eight, in increasing ``j``, all
at the cell's carrier word ``desc.fcw`` and offset 0. The winner is the
candidate with the largest metric; the lowest ``j`` wins a tie. It is
confirmed when its metric is at least ``JOB_CONF_THR`` (unsigned 32-bit).
Otherwise the group has failed and the next group is verified.

Refinement
~~~~~~~~~~

A confirmed winner with phase ``q_w`` is correlated at three carrier words,
in this order: the cell's bin (``fcw``), bin - 1 (``fcw - JOB_STEP_FCW``) and
bin + 1 (``fcw + JOB_STEP_FCW``). At each bin the sample offsets
``-(K+1) .. K+1`` are measured, in increasing offset, eight per pass (one pass
per bin for ``K`` of 1 or 2, two for ``K = 4``). The refined winner is the
largest metric over the three bins and the offsets ``-K .. K``. Ties go to
the earlier bin in the order above, then to the lower offset. With ``m0``
its metric, ``m-`` and ``m+`` the metrics of the same bin at offsets one
below and one above, and ``lo = min(m-, m+)``, ``hi = max(m-, m+)``, the
fraction in samples is::

    K = 1:   delta = (m+ - m-) / (m0 + hi - 2*lo)
    K > 1:   delta = (m+ - m-) / (2*(m0 - lo))

Both forms are the exact peak of a noise-free correlation triangle of half
width ``K`` samples: at ``K = 1`` the far neighbour lies on the clipped
side of the triangle, at larger ``K`` both lie on its slopes. The
magnitude is computed as the 8-bit quotient::

    qd = min(255, floor(|m+ - m-| * 256 / den))      (0 when den = 0)

by eight steps of shift and subtract, and takes the sign of ``m+ - m-``
(negative when ``m+ < m-``). When the winner is not at the edge of the
offsets, ``qd`` is at most 128.
The refined phase in 1/256 chip is::

    theta = q_w*256 + floor((o*256 + sign*qd) / K)

with ``o`` the refined offset, and ``m_vdone_chips`` = ``floor(theta/256)
mod L`` and ``m_vdone_frac`` = ``theta mod 256``. ``m_vdone_bin`` is the
cell's bin plus -1, 0 or +1 (8-bit wrap), and ``m_vdone_fcw`` the carrier
word of that bin.

Result
------

``m_vdone_valid`` pulses once per candidate cell, after the last group.

.. list-table::
   :header-rows: 1

   * - Field
     - Confirmed
     - False alarm
   * - ``m_vdone_confirmed``
     - 1
     - 0
   * - ``m_vdone_chips``, ``m_vdone_frac``
     - refined phase
     - 0
   * - ``m_vdone_segment``
     - ``j`` of the winner
     - ``j`` of the best candidate of the last group
   * - ``m_vdone_ns``
     - ``Ns`` of the confirmed group
     - ``Ns`` of the cell
   * - ``m_vdone_bin``, ``m_vdone_fcw``
     - refined bin and its word
     - the cell's bin and word
   * - ``m_vdone_metric``
     - metric of the winner at segment resolution
     - largest metric of the last group

Phase arithmetic
----------------

Every phase is reduced modulo ``L`` by one serial reducer of 28 steps (one
per bit, restoring). For a group it forms ``N mod L``, ``(d + N) mod L`` and
``c(-1) = (p + L - ((d + N) mod L)) mod L``; each next candidate is the
previous one plus ``N mod L``, less ``L`` when that reaches ``L``. A
refinement correlator at offset ``o`` starts at ``(q_w + 2L + floor(o/K))
mod L`` with sub-chip count ``o mod K``, and the result chips are
``(q_w + 4L + floor(theta_offset / 256)) mod L``, where ``theta_offset`` is
``theta - q_w*256``. The arithmetic assumes ``L`` of at least 2. Each start phase is sent to
the jump engine, and the correlator's generator is loaded with the returned
state and phase.

Timing
------

A pass costs the phase set-up, one jump request per used correlator (each
waits for its response), the wipe's latency from command to first beat, the
``(P+1)*N*K`` beats of the stream and a 12-cycle drain. At ``N`` = 4,096,
``F`` = 10, ``K`` = 1, ``P`` = 1 a group needs at most two segment passes (``F + 2``
= 12 candidates) and three refinement passes, which is about
``5 * (8,192 + 8*70 + 60)`` = 44,000 cycles with the jump engine at its
64-cycle bound, against two bin times (81,920 cycles). The testbench
measures 43,499 cycles from ``verify_grant`` to ``m_vdone_valid`` for a
group of ``F + 2`` candidates that is confirmed and refined
(``verify_cycles_4096``). Each further group of a cell that fails adds its
segment passes, about 9,000 cycles per pass, so a cell whose first group
fails can exceed two bin times. At ``P = 2`` every pass streams 12,288
beats, and the same group takes 63,977 cycles in the testbench
(``verify_p2_cycles_4096``).

Noise-free, the fraction is exact for an ideal correlation triangle. The
partial correlation of the code over ``N*K`` samples adds an error of the
order of ``1/sqrt(N*K)`` chip.

Parameters of later builds
--------------------------

The rules above hold for ``K`` of 2 and 4 (agreement within one chip,
offsets in samples, the second fraction formula), and the logic takes
``K`` from the job. Only ``K = 1`` is exercised by the unit tests, at
``P`` of 1, 2 and 4.
