xt_trk
======

xt_trk tracks the code and carrier of every link that an acquisition has
handed off. It has two correlator lanes of one design. The live lane takes
the 8-bit samples of whichever tracked link owns the current slot, and the
handoff lane makes one pass over a stored capture after a detection. Both
lanes send their integration dumps to one loop processor, which runs the
discriminators, loop filters and lock detectors and writes the link's
context. A propagator moves a context to any sample time, forward or
backward, for slot starts, for the start of a handoff pass and for
``time_strobe`` measurements.

Every value below is an integer. ``>>>`` is an arithmetic shift right
(floor), ``mod`` gives a non-negative result, and a width in brackets is the
two's complement width of a signed value or the width of an unsigned one.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``xt_trk``
     - Unit top: live and handoff control, jump and propagator arbitration
   * - ``xt_trk_fifo``
     - Sample FIFO behind the ingress tracker stream, 58 entries
   * - ``xt_trk_lane``
     - Correlator lane: code NCO and generator, carrier NCO and rotator,
       weighted replica, early, prompt and late accumulators
   * - ``xt_trk_start``
     - Lane start: propagation, code jump and lane load, one per lane
   * - ``xt_trk_loop_queue``
     - Dump queue, two live entries and one handoff entry
   * - ``xt_trk_loop``
     - Loop processor: step sequence, discriminators, filters, lock
       detectors, C/N0 and context update
   * - ``xt_trk_loop_block``
     - Live block of the loop processor: pairs, sum, pending phase step,
       reciprocal table, gate and carrier lock at the block close
   * - ``xt_trk_loop_adder``
     - Shared adder of the loop processor: operands of each step, shift
       and sum
   * - ``xt_trk_loop_side``
     - Side units of the loop processor: CORDIC, code discriminator, the
       two aiding multipliers and the logarithm
   * - ``xt_trk_ctx``
     - Context store, one context per link
   * - ``xt_trk_prop``
     - Propagator
   * - ``xt_trk_strobe``
     - Strobe measurement and record formation

Link state
----------

Each link has a tracking state, readable in ``TRK_STATUS``.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - off
     - Not tracked
   * - 1
     - handoff
     - A detection asked for handoff and its pass has not written the
       context yet
   * - 2
     - pull-in
     - Tracked, frequency pull-in on the pull-in period
   * - 3
     - track
     - Tracked, carrier locked, on the link's own period
   * - 4
     - lost
     - Code lock was lost; not tracked

A link is tracked in states 1, 2 and 3. The live lane and the strobe serve
links in states 2 and 3 only. A detection whose job asks for handoff moves
the link to state 1 in the cycle in which the result is reported. The stop
command (``TRK_CMD``) moves a link to state 0 at once from any state.

Generations
~~~~~~~~~~~

Each context carries a 4-bit generation ``gen`` that tells the store whether
a loop write was computed from the context that is current. Reset clears
``gen`` to 0. The handoff write that starts a pass sets it to ``gen + 1``
(mod 16), computed by the store from the stored value, and the ``gen``
field of the pass context is ignored. A stop of a link in state 1, 2, 3 or
4 advances ``gen`` by one, and a stop of a link in state 0 changes nothing.

A lane run (a live slot or a handoff pass) takes ``gen`` from the context
it reads at its start and puts it in every dump. The loop processor writes
the context with the ``gen`` of the dump, not the one it read. The store
takes a loop write only when the written ``gen`` equals the stored one and
the state is not 0 or 4, and returns ``wr_taken`` in the cycle of the
write. Interrupt 4 fires only for a taken write. A slot or pass that is
still running or queued for a stopped link therefore changes nothing, even
when the link has been handed off again in the meantime.

Context
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``chip``
     - 25
     - Code phase, whole chips, 0 to ``L-1``
   * - ``frac``
     - 32
     - Code phase fraction, chips times ``2^32``
   * - ``rate0``
     - 34
     - Steady code rate, the carrier-aided rate of ``pll_int`` without the
       DLL term, unsigned, chips per sample times ``2^32``
   * - ``cphase``
     - 32
     - Carrier phase, cycles times ``2^32``
   * - ``time``
     - 48
     - Sample time at which the phases hold
   * - ``pll_int``
     - 32
     - PLL integrator, signed, carrier frequency in cycles per sample times
       ``2^32``
   * - ``freq``
     - 32
     - Frequency indicator, the true frequency minus ``pll_int``, signed,
       same unit
   * - ``angle``, ``angle_valid``
     - 16, 1
     - Prompt angle of the previous dump, and whether the FLL may use it
   * - ``slots``
     - 4
     - Blocks that have moved ``freq`` since the handoff or since the gate
       last shut, 0 to 15
   * - ``gate``
     - 1
     - First-dump gate, open or shut (see Slot-rate loop)
   * - ``sched``
     - 4
     - Position in the schedule of the slot-rate gain, 0 to ``ks``
   * - ``sig``, ``dev``
     - 36, 36
     - Signal and deviation filters of the C/N0 estimate, unsigned
   * - ``sig_valid``
     - 1
     - ``sig`` holds a value
   * - ``cn0``
     - 16
     - C/N0 estimate, signed
   * - ``carrier_lock``, ``carrier_count``
     - 1, 8
     - Carrier lock state and its count of disagreeing blocks in a row
   * - ``code_lock``, ``code_count``
     - 1, 8
     - Code lock state and its disagreement counter
   * - ``coarse``
     - 1
     - The state comes from a handoff pass alone
   * - ``state``
     - 3
     - Link state (see above)
   * - ``cfg``
     - 80
     - Code configuration of the link (taps, degree, initial state,
       length), taken from the job that handed off
   * - ``log2k``
     - 2
     - ``log2 K`` of that job
   * - ``gen``
     - 4
     - Generation (see above)
   * - ``skipped``
     - 8
     - Dumps left out of the loops since the handoff, saturating at 255,
       shown in ``TRK_STATUS[15:8]``

A context holds 466 bits, so the eight contexts take 3,728 of the 4,096
bits that a flop array may hold outside the RAM wrapper. The nominal code
rate is ``2^32 >> log2k``. The loop processor answers a full dump with a
code rate and a carrier word for the lane (see Loop filters)::

    aid  = (fcw * AID) >>> 32          (fcw signed, AID unsigned, product [65])
    rate = (2^32 >> log2k) + aid + dll (mod 2^34)

where ``dll`` is the DLL term of that dump. ``rate`` and ``fcw`` hold the
proportional corrections of the dump, which are meant for the next periods
of the running slot only. Applied across a slot gap of many periods they
would move the phases many times too far, so they go to the lane and are
not stored. Every propagation and every slot start uses the steady values
instead::

    rate0 = (2^32 >> log2k) + ((pll_int * AID) >>> 32)   (mod 2^34)

and ``pll_int`` for the carrier.

Propagation
-----------

The propagator moves a context from its ``time`` to a target time ``t``.
The elapsed time is ``d = t - time`` taken as a signed 48-bit value, so a
context up to ``2^47 - 1`` samples newer than the target moves backward::

    total  = chip * 2^32 + frac + rate0 * d       (signed, [116])
    chip'  = (total >>> 32) mod L
    frac'  = total mod 2^32
    cphase' = (cphase + pll_int * d) mod 2^32

Every other field is copied. The modulo is taken by shift and subtract, and
the products are pipelined. A request is answered in at most 96 cycles.

Correlator lane
---------------

A lane runs one slot, or one handoff pass, as a sequence of samples
``x(n) = xi(n) + j xq(n)`` with consecutive sample times. It starts from a
context propagated to the sample time of ``x(0)`` minus one, which gives the
phases ``P(-1) = (chip, frac)`` and ``theta(-1)``. Its first periods run on
``rate = rate0`` and ``fcw = pll_int`` of the context, and it advances once
per sample::

    P(n+1)     = P(n) + rate          (chip wraps from L-1 to 0)
    theta(n+1) = theta(n) + fcw (mod 2^32)

The carrier phase of sample ``n`` is ``theta(n)``. The rate and ``fcw``
of a period are those in force when its first sample is taken, and
``P(n+1)`` is formed with the rate of sample ``n``'s period. A new rate
therefore moves the phase from the second sample of its period on, and the
phases in a dump are those of the sample after its last one.

Replica
~~~~~~~

The replica at code phase ``P = (c, f)`` models the same band-limited pulse
as the receiver: the sample interval ``[P, P + 1/K)`` in chips is weighted
by the part that lies on each side of a chip edge, with 12 fraction bits::

    u   = f + (2^32 >> log2k) - 2^32                     (signed)
    w   = 0                                  when u <= 0
    w   = min(4096, (u << log2k) >> 20)      otherwise
    rep = a(c) * (4096 - w) + a(c+1 mod L) * w           (signed, [14])

``a(n)`` is chip ``n`` of the code as +1 or -1 (chip value 0 is +1), as in
the code recurrence of the interface specification. The prompt replica of
sample ``n`` is ``rep(P(n))``, the early replica is ``rep(P(n+1))`` and the
late one ``rep(P(n-1))``, exactly one sample either side. Noise-free, the
normalized early-minus-late difference of this replica is zero at the true
delay for every ``K`` and close to the code phase error in chips.

Rotation
~~~~~~~~

Sample ``n`` is rotated by ``-theta(n)`` with the wipe unit's sine table
(``xt_wipe``, the quarter-wave table of 256 entries addressed by the top
ten bits of the phase)::

    vi = xi * cos + xq * sin         (signed, [25])
    vq = xq * cos - xi * sin
    yi = (vi + 128) >>> 8            (signed, [16])
    yq = (vq + 128) >>> 8

The live lane takes the 8-bit components from before requantization. The
handoff lane takes the 4-bit components of the capture, sign-extended.

Accumulation and dumps
~~~~~~~~~~~~~~~~~~~~~~

Six accumulators of 48 bits sum ``yi * rep`` and ``yq * rep`` for the early,
prompt and late replicas. A period holds ``T = 2^t`` samples, where ``t`` is
taken when the period starts:

.. list-table::
   :header-rows: 1

   * - State
     - ``t``
     - Range
   * - 1 (handoff pass)
     - ``t_pass = log2 N + log2 K - 2`` at every fold factor ``P``, so a
       pass of ``2(P+1)*N*K`` samples holds ``8(P+1)`` periods
     - 8 to 12
   * - 2 (pull-in)
     - ``t_pull``, ``TRK_PERIODS[11:8]``, values below 8 act as 8
     - 8 to 15
   * - 3 (track)
     - ``TRK_PERIODS[3:0]``, values below 10 act as 10
     - 10 to 15

The pass period does not depend on ``TRK_PERIODS``. The lane dumps at the
end of each period and at the end of the slot or pass. A dump of ``T``
samples is full and a dump of fewer samples is short. A slot or pass that
ends on a period boundary ends with that full dump and no short one. When
the last sample of such a live slot carries no last mark, the lane has
handed that full dump on before it learns of the end. It then hands an
end mark when the end arrives: the same dump again with ``count`` of 0,
``step`` of 0, ``full`` and ``first`` clear and the last flag set. Every
dump carries the six means, formed with the ``t`` of its period whether it
is full or short::

    m = (sum + 2^(t-1)) >>> t        (signed, [32])

so the means of a short dump are smaller by about ``count / T``. Every dump
also carries the link, the lane, the number of samples ``count``, ``t``,
the sample time after its last sample, the phases ``P`` and ``theta`` of
the sample after its last one, the carrier word ``fcw_used`` of its period
and ``fcw_before`` of the period before it (the start word in the first
period), the carrier phase step ``step`` (signed, [16], cycles times
``2^16``) that the lane applied at the start of its period, or 0, the
generation ``gen`` of the context the run started from, and ``first``, set
on the first dump of a slot or pass.

Updates
~~~~~~~

The loop processor answers every full dump with new values of ``rate``,
``fcw``, the state and a carrier phase step. A short dump always ends its
run and is not answered. A lane applies the answer to dump ``k`` when
period ``k + 2`` starts, so periods 0 and 1 of a slot run on the context's
values, and period ``k + 2`` runs on the answer to dump ``k``. The state
decides the length of that period. The step is added to the carrier phase
of the first sample of period ``k + 2``::

    theta(first sample of k + 2) = theta(sample after k + 1) + (step << 16)

and the dump of period ``k + 2`` reports it. Only the answer to the first
dump of a live slot carries a step other than 0. The answer to a dump that the store did not take
(another generation) is applied all the same, and the run's later writes
are not taken either.

A period can be as short as 256 samples. If the answer to dump ``k`` is not
there when period ``k + 2`` would start, the lane holds its samples until it
is. The handoff lane never has to, because it holds after every dump until
that dump has been written (see Handoff). The live lane's samples wait in
the sample FIFO.

Loop processor
--------------

The loop processor serves dumps one at a time from a queue with two live
entries and one handoff entry. A live dump is served before a handoff dump,
and the dumps of one lane are served in arrival order. Each lane presents a
dump only while its lane has a free entry (``s_dump_ready``). While both
live entries are full, the live lane holds its sample intake and the FIFO
absorbs the samples (a drop is counted as usual). The handoff lane holds
after every dump anyway, so its one entry is never full when it has a
dump. ``ho_written`` pulses for one
cycle when a handoff dump has been finished, written or not taken.

The processor reads the link's context and settings as they stand when it
takes the dump, and writes the context with the dump's ``gen`` when it
finishes. The dumps of one run therefore each see the write of the one
before. A dump that the loops take is written 89 cycles after the processor
takes it, and a dump that closes a block 135 to 168 cycles after
(``trk_pass_beside_live_nk16384`` prints both). Every dump is answered within
512 cycles of its arrival in the queue, so a live period of 256 samples at
the 40 MS/s input never waits for its answer.

Dumps left out
~~~~~~~~~~~~~~

A dump of fewer than ``2^(t - min_shift)`` samples is left out of the loops,
where ``min_shift`` is ``TRK_PERIODS[19:16]`` (reset 2, a quarter of the
period) and ``t`` is that of the dump's period. In hardware the test is
``count >> max(0, t - min_shift)`` equal to zero. A ``min_shift`` of 0
leaves out every short dump, and a full dump is never left out. A dump left
out writes ``chip``, ``frac``, ``cphase`` and ``time`` from the dump (a
live dump adds ``pending << 16`` to ``cphase``), clears ``angle_valid`` and
increments ``skipped`` (saturating at 255), so its samples advance the
phases but do not reach the filters or the C/N0 estimate. A left-out live
dump that ends its slot also closes the open block (see Blocks and the
frequency indicator).

An end mark has no samples and is left out in the same way, but it keeps
``angle_valid`` and ``skipped``. It writes the phases and time of the dump
that it repeats, so apart from closing the open block it leaves the
context as it was. Like every dump left out, it keeps ``rate0``, which the
next taken dump of the link forms again from ``pll_int``.

Every other dump, full or short, runs the steps below and then writes the
phases and time from the dump, together with every field it computed.

CORDIC
~~~~~~

The vectoring CORDIC takes ``(x, y)`` as signed 32-bit values and returns
an angle ``z`` (cycles times ``2^16``, mod ``2^16``) and a magnitude ``r``
(unsigned, about 1.6468 times ``|x + jy|``). Registers are 35 bits::

    if x < 0:  x, y, z = -x, -y, 32768
    else:      z = 0
    for i in 0 .. 15:
        if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A(i)
        else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A(i)
    r = x,  z = z mod 2^16

with ``A(i) = round(65536 * atan(2^-i) / (2 pi))``: 8192, 4836, 2555, 1297,
651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0.

It runs on the prompt mean and gives its angle ``a`` and magnitude ``mp``.

Discriminators
~~~~~~~~~~~~~~

The code discriminator projects the early-minus-late difference on the
prompt. A magnitude discriminator would follow the sign of the code's
partial autocorrelation when the error is below about ``1/sqrt(T)`` chip,
and could not range to 1/256 chip at ``K = 1``. All six means are first
shifted right by the smallest common ``s`` that brings each of them into
``-2^15 .. 2^15-1``::

    ei = EI >>> s, eq = EQ >>> s, pi = PI >>> s, ...      (signed, [16])
    num = (ei - li) * pi + (eq - lq) * pq                 (signed, [35])
    den = (ei + pi + li) * pi + (eq + pq + lq) * pq       (signed, [36])
    q   = 0                                     when den <= 0
    q   = sign(num) * min(32767, trunc(32768 * |num| / den))   otherwise

    fold(v)  = ((v + 16384) mod 32768) - 16384       (signed, [16])
    phi      = fold(a)                     Costas phase error
    dphi     = fold(a - angle)             FLL phase change

``trunc`` rounds toward zero, and the quotient is formed by shift and
subtract, 15 bits. ``q / 32768`` is the code phase error in chips. Both
products change sign together under a data transition, so ``q`` does not.

Weight and gap
~~~~~~~~~~~~~~

A short dump has less signal than a full one, but its normalized
discriminators are as large, so its filter steps are weighted by its
sample count over the period, to the nearest power of two. The first dump
of a slot follows the gap since the link's previous write, and its
integrator term is scaled by the period over that gap. Both use the
nearest power of two of a count::

    e(v) = (lg(v) + 8) >> 4              leading one of v, plus 1 when the
                                         bit below it is set; e(0) = 0
    w    = t - e(count)                  weight shift, 0 for a full dump
    G    = (dump time - context time) mod 2^48     elapsed samples
    g    = max(0, e(G) - t)              gap shift, first dumps only, else 0

``lg`` is the function of the C/N0 estimate (see Lock detectors), here on
up to 48 bits. ``w`` lies between 0 and ``min_shift``. ``G`` includes the
dump's own samples, so a first dump right after the previous period of the
same link has ``g`` of 0.

Loop filters
~~~~~~~~~~~~

The settings are ``kd``, ``kp``, ``ki``, ``ks``, ``kf`` and ``kf_live`` of
``TRK_GAINS``, and ``FT``, ``n_min`` and ``n_floor`` of ``TRK_FREQ_THR``.
A live dump refers its phase error to the phase step of its slot that the
lane has not applied yet (``pending``, see Slot-rate loop), and a pair adds
back the step that the lane applied between its two dumps::

    pending = pending - step                            live dumps
    phi     = fold(a - pending)                         (fold(a) on a pass)
    dphi    = fold(a - angle + step)                    when pair
    words   = fcw_before + fcw_used - 2 * pll_int       (signed, [35])
    meas    = ((dphi << 16) >>> t) + (words >>> 1)      when pair
    dll     = (q << 17) >>> (t + kd + w)
    pll_int = pll_int + ((phi << 16) >>> shift)         when int
    freq    = freq - (pll_int - pll_int as read)
    fcw     = pll_int + ((phi << 16) >>> (t + kp + w))  (pll_int on a
                                                        live first dump)
    rate    = (2^32 >> log2k) + ((fcw * AID) >>> 32) + dll
    rate0   = (2^32 >> log2k) + ((pll_int * AID) >>> 32)
    angle   = a,  angle_valid = 1

with ``shift = t + w + g + sched`` on a live first dump with ``g > 0`` (a
slot-rate dump) and ``t + ki + w`` otherwise. ``pll_int``, ``freq`` and
``fcw`` wrap at 32 bits, and ``meas`` is kept whole. A right shift by 31
or more gives 0 or -1. The conditions are:

* ``pair`` (frequency measurement): ``angle_valid`` set, ``first`` clear
  and the dump full, in every state. ``dphi`` is 0 otherwise.
* ``int`` (PLL integrator): every handoff dump, the first dump of a live
  slot when ``g`` is 0, or when ``gate`` is open and ``|phi| < 12288``
  (3/16 cycle), and every settled live dump.

A live dump is settled when its slot's first dump has a gap shift ``g``
of 0 and two or more dumps of the slot came before it. A slot that follows
its link's previous write closely, such as a long slot right after the
handoff pass or back-to-back slots, is settled from its third dump and
tracks within the slot on ``ki``. A slot after a gap is never settled, so
in the slot schedule the integrator moves only by the slot-rate term and
the FLL. In-slot terms there would carry their noise over the next gap: at
a pull-in period of 256 samples a 4,500-sample slot has eight dumps after
the first ``2 + g`` (``g`` of 7), and their ``ki`` terms moved the
integrator by about 2e-5 cycle per sample rms per slot at -10 dB.

On the handoff lane every pair also moves the indicator and steps the FLL
at ``kf``, in that order and before the integrator term::

    freq    = freq + ((meas - freq) >>> kf)
    pll_int = pll_int + (meas >>> kf)

A pass has 15 pairs and no gap, and ``kf`` of 2 leaves about 1 % of its
residual. A live dump takes neither step. Its pairs are summed over the
block instead (see Blocks).

The Costas angle of a dump is the carrier phase of the signal against the
lane's carrier over its period. Between two full dumps of one run it moves
by the true frequency minus the lane's carrier words, over half of each
period, less any phase step between them. Adding back half of each word's
excess over the integrator, and the step, leaves the frequency error of
the integrator itself, ``meas``. The PLL's own corrections within a slot
therefore cancel out of it. A pair across a slot gap is never used,
because its range would be only ``1 / (4 G)`` and its gain ``G / T``
times too high, so the first dump of every slot or pass restarts the
reference.

The FLL reads a phase change of more than 1/4 cycle per period as its
alias, and the Costas error folds at the same point. After a handoff the
frequency error can be half a Doppler step. The pass period keeps the step
times the period at 1/8 cycle or less for every step the handoff job
accepts (rejection reason 15), which leaves the FLL a residual of at most
1/16 cycle per period.

Slot-rate loop
~~~~~~~~~~~~~~

Across a gap of ``G`` samples the carrier phase drifts by the integrator's
frequency error times ``G``. The first dump of a live slot measures that
carried phase, modulo half a cycle, and it is the slot-rate loop's only
measurement of the frequency to that accuracy (about 0.018 cycle rms at
-10 dB per sample, which is ``5.6e-7`` cycle per sample over
``G = 32,768``). Its answer removes the phase and corrects the frequency:

* The answer to the first dump is the phase step ``step = phi`` and ``fcw =
  pll_int``, with no proportional term. The lane adds the step to its
  carrier phase when the answer takes effect (period 2), and the
  processor keeps it as ``pending`` until the dump that reports it. Every
  live write stores ``cphase = dump cphase + (pending << 16)``, so when
  the slot ends before period 2 the step still reaches the written phase.
  The later dumps of the slot are referred to the step through ``pending``
  and measure only what builds up within the slot.
* With ``g > 0`` and the gate open, the integrator takes ``phi`` over the
  gap at the scheduled gain ``2^-sched``: the whole carried phase as a
  frequency in the first gated slot, then half, a quarter and so on down
  to ``2^-ks``, one halving per slot that takes it (``sched = min(ks, sched
  + 1)``). The gap is taken to its nearest power of two, ``2^(t + g)``,
  so the first term is within a factor of 1.41 of the whole.
* A slot-rate dump whose gate is open but whose ``|phi|`` is 12,288 or more
  shuts the gate and restarts the indicator (``gate = 0, sched = 0, slots =
  0``). A carried phase past 3/16
  cycle inside the gate means that the indicator, near its threshold,
  misjudges the integrator, and the FLL must take over. Without this a
  link can sit at an error of nearly ``1/(4 G)``, where the carried phase
  folds at a quarter cycle, with the gate open and every term refused.

The slot-rate loop is second order: the step sets the phase and the
scheduled gain the frequency. The floor ``ks`` sets its steady noise. At
the reset ``ks`` of 3 a slot's carried phase moves the integrator by about
``5.6e-7 / 8`` rms, 0.003 cycle over the next gap.

Blocks and the frequency indicator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pairs of a live slot are summed into a block. The loop processor keeps
one block for the live lane, cleared by the first dump of every live
slot::

    total = total + meas,  pairs = pairs + 1           each pair (wraps at
                                                        32 bits)

A block closes on the dump that brings ``pairs`` to 16 and at the end of
its slot, when ``pairs`` is at least 1, however the slot ends:

.. list-table::
   :header-rows: 1

   * - Slot end
     - Dump that closes the block
   * - Last mark (``tlast``)
     - The last dump, full, short or left out
   * - ``tuser[3]`` low, another link, or a FIFO drop, inside a period
     - The short dump of the samples since the last period boundary, or
       that dump left out
   * - The same, exactly on a period boundary
     - The end mark that follows the last full dump

The end mark closes the block with the same sum and pairs as the full dump
before it would have done with the last flag, so the indicator, the gate,
the FLL step and the carrier lock decision of a slot do not depend on
whether its last sample carries ``tlast``. A slot that a reset cuts short
closes no block. A long slot is served as blocks of 16 pairs. Closing a
block does the following, in this order, after the code lock detector::

    measured = scale(total, pairs)
    slots    = min(15, slots + 1)
    freq     = freq + scale(measured - freq, min(slots, n_floor))

    gate     = 0                       when slots < n_min
             = |freq| < FT             when the gate is open
             = |freq| < (FT >> 1)      when it is shut
    sched    = 0,  slots = 0           when the gate shuts here

    pll_int  = pll_int + (measured >>> kf_live),  freq = freq - that step
                                       when the gate is shut

    agrees   = gate and |phase| < TRK_PLL_THR

``scale(v, c)`` is ``v`` for ``c`` of 1 and otherwise ``(v * floor(2^32 /
c)) >>> 32``, the high word of the signed product. ``measured - freq`` is
taken to 32 bits before the product. ``kf_live`` of 0 takes ``kf``.
``phase`` is the phase error ``phi`` of the block's first dump (the slot's
first dump, or the dump that closed the previous block), and ``total`` and
``pairs`` are cleared after the block closes. The answer and ``rate0`` of
that dump use ``pll_int`` after the FLL step.

The indicator ``freq`` estimates the true frequency minus the integrator
as it stands. It moves once per block at gain ``1/slots``, the mean of
every block since the handoff or since the gate last shut, down to the
floor ``1/n_floor``, so its
noise does not depend on the period. ``slots`` is 0 in the pass context,
so the first live block replaces whatever the pass left. Every integrator
step (pass FLL, slot-rate term, in-slot term and block FLL step) is taken
from the indicator in the same update. The gate and carrier lock stay off
until ``slots`` reaches ``n_min``. The gate opens at half ``FT`` and
shuts only above ``FT``, so a locked link whose indicator wanders does not
shut it on noise, and the schedule and the FLL restart only when it does.

Every closure of the gate, by the indicator or by a carried phase past 3/16
cycle, also restarts the indicator, so the next block replaces it and the
gate stays shut until ``slots`` reaches ``n_min`` again, as after a
handoff. At its floor gain the indicator lags a change of the error by
about ``n_floor`` blocks. After a false lock it still holds part of the
alias that it left while the FLL steps the integrator back, so it can read
within ``FT / 2`` of zero while the integrator is more than half a spacing
off. The first gated slot would then pull the integrator onto the alias
next to the carrier, and carrier lock would follow there.

Outside the gate the live FLL steps once per block by the block's mean
measurement, so its gain and noise per slot do not depend on ``t_pull``.
Inside the gate it takes no step, because a slot's measurement carries
about ``6.6e-6`` cycle per sample rms at -10 dB per sample, which over the
gap is far more than carrier lock can hold.

Lock detectors
~~~~~~~~~~~~~~

On a full dump only::

    sig  = mp, dev = 0, sig_valid = 1               when not sig_valid,
                                                    or on a live dump with coarse set
    sig  = mp, dev unchanged                        else on the first dump of a slot
    sig  = sig + ((mp - sig) >>> 3),
    dev  = dev + ((|mp - sig_old| - dev) >>> 3)     otherwise
    cn0  = 2 * lg(sig) - 2 * lg(dev) - 16 * t        (signed, [16])

``sig_old`` is ``sig`` before this dump. A short dump leaves ``sig``,
``dev``, ``sig_valid``, ``cn0`` and the code lock detector unchanged,
because its magnitude is smaller by its count over the period and the
power-of-two weight would leave it off by up to 1.5 times. The handoff pass
correlates 4-bit samples and the live lane 8-bit ones, so the first live
dump starts the C/N0 filters again rather than read the change of scale as
noise (when that dump is short, the filters are not started again).

The level of the correlation depends on the code's fractional delay, most
at ``K = 1``, and code Doppler moves that delay by up to about half a chip
over a slot gap. The first dump of a slot therefore only sets ``sig``, and
``dev`` measures the changes within a slot. ``lg(v)`` is 16 times the
position of the leading one of ``v`` plus the four bits below it
(``lg(0) = 0``, ``lg(1) = 0``, ``lg(3) = 24``).

``cn0`` is in units of 1/16 of a factor of two (``3.0103 * cn0 / 16`` dB).
``dev`` is a mean absolute deviation taken against a ``sig`` that starts
again in every slot, so ``cn0`` reads above the SNR per sample as the README
defines it ("Measured results"). At a delay of whole chips, on the
reset period of 1,024 samples in slots of 4,500, it reads 2.2 to 2.6 dB
above the SNR from -16 to 0 dB per sample, and about 1.3 dB more on
256-sample periods. There, subtracting 2.4 dB and adding ``10 log10`` of the
sample rate gives C/N0 in dB-Hz within 0.5 dB. At ``K = 1`` a delay of a
fraction ``f`` of a chip splits each sample between two chips, which lowers
the power that the correlation collects by the factor ``(1 - f)^2 + f^2``
(3 dB at half a chip), and code Doppler moves ``f`` within a slot. Above
-6 dB per sample both also add to ``dev``. At -10 dB per sample (-53.2
units) the signal generator of the models gives these means in track at the
reset settings (``python3 dv/model/trk_schedule_study.py cn0``):

.. list-table::
   :header-rows: 1

   * - Code delay
     - ``K = 1``
     - ``K = 2``
   * - Whole chips, no code Doppler
     - -41.2
     - -41.2
   * - Whole chips and a quarter, no code Doppler
     - -51.2
     - -46.3
   * - Whole chips and a half, no code Doppler
     - -58.1
     - -40.6
   * - Random, with code Doppler (the settings study's links)
     - -53.9
     - -45.3

A detector keeps a lock bit and a count of disagreements in a row. Code
lock is decided per full dump: a dump agrees when ``cn0`` is at least the
code lock threshold, and after ``TRK_LOCK_COUNT[7:0]`` disagreeing dumps in
a row the bit flips. The threshold follows the state of the context that
the processor reads with the dump. It is ``cn0_pull``
(``TRK_CN0_THR[31:16]``) in states 1 and 2, the handoff pass and pull-in,
and ``cn0_track`` (``TRK_CN0_THR[15:0]``) in state 3. The pass runs on
periods of 256 to 4,096 samples like pull-in, and its link goes on to
pull-in, so it takes the pull-in threshold. The dump after a change of
state still runs on the period of the state before, and it is compared with
the threshold of the new state.

Carrier lock is decided per block of a live slot (``agrees`` above): it is
set after ``gain_run`` (``TRK_LOCK_COUNT[11:8]``) agreeing blocks in a row
and cleared after ``lose_run`` (``[15:12]``) disagreeing ones. An
agreeing block clears the count of a set bit and a disagreeing one the
count of a clear bit. A count of dumps would let one noisy slot of four
dumps both grant and revoke lock. The pass does not update carrier lock.

The state then follows the locks, in this order:

* code lock fell in this dump: state 4 (lost), interrupt 4 (lock lost);
* state 2 and carrier lock set: state 3;
* state 3 and carrier lock clear: state 2 (FLL fallback).

In state 1 code lock is updated but the state stays 1 and no interrupt
fires. The last dump of the pass, full, short or left out, then moves the
link to state 4 with interrupt 4 if code lock is clear, and otherwise to
state 2 with carrier lock and its count cleared. The period of the next
periods follows the new state.

Programming rules
~~~~~~~~~~~~~~~~~

A link's pull-in and tracking periods must each fit at least three times
in its slot. A slot that holds fewer than two full dumps forms no pair:
its block never closes, so no measurement moves ``freq`` or ``slots``, it
takes no FLL step and makes no carrier lock decision. Its first dump still
answers with its phase step (written into ``cphase`` if the slot ends
first) and, inside the gate, the slot-rate term, which is taken from
``freq`` as every integrator step is. A slot of exactly two full periods
has one pair and closes a block. A link whose every slot
is like that keeps the frequency that its pass left and never reaches
carrier lock. With two full dumps the one pair comes from periods that
both run on the stored state, which is why three are required. A long
slot with ``g`` of 0 reaches carrier lock after ``n_min + gain_run - 1``
blocks of 16 pairs at the earliest, so one slot of 400,000 samples on a
4,096-sample period (six blocks) needs ``n_min`` and ``gain_run`` below
the reset values (``trk_pullin_limit`` commits ``TRK_LOCK_COUNT`` 0x1102
and ``n_min`` of 2).

Thresholds and noise
~~~~~~~~~~~~~~~~~~~~

On noise alone ``cn0`` reads about ``30 - 16 * t`` on average, and single
readings reach about 35 above that. A signal at -10 dB per sample on the
settings study's links at ``K = 1`` reads -54 on average on 1,024-sample
periods, -49 on 512 and -44 on 256, and 98 % of its readings lie within a
span of 62 to 72 units (the ``cn0`` study, held in pull-in on the shorter
periods with ``--periods 0x0002080A --pll-thr 0`` and ``0x0002090A``). The
reset thresholds are ``cn0_pull`` of -88 for the pass and pull-in and
``cn0_track`` of -96 for track (``TRK_CN0_THR`` 0xFFA8FFA0).
Both lie above the mean of noise alone at every period that their states
can run on:

.. list-table::
   :header-rows: 1

   * - Period (samples)
     - ``t``
     - Noise alone, ``30 - 16 * t``
     - Noise alone, measured
     - Reset threshold of the states that run on it
   * - 256
     - 8
     - -98
     - -96.9
     - -88 (pass, pull-in)
   * - 512
     - 9
     - -114
     - -113.4
     - -88 (pass, pull-in)
   * - 1,024
     - 10
     - -130
     - -128.3
     - -88 (pass, pull-in), -96 (track)
   * - 2,048
     - 11
     - -146
     - -146.6
     - -88 (pass, pull-in), -96 (track)
   * - 4,096
     - 12
     - -162
     - -160.8
     - -88 (pass, pull-in), -96 (track)
   * - 8,192 to 32,768
     - 13 to 15
     - -178 to -210
     - not run
     - -96 (track)

The measured means are those of ``python3 dv/model/trk_schedule_study.py
noise`` at 30 LSB rms per component, where 26.3 % of the readings at 256
samples reach -88 and 0.5 % at 1,024 samples reach -96. A single threshold
could not serve both states. At 256 samples it has to sit well above the
noise mean of -98 to drop a lost signal quickly, but at -10 dB per sample
-64 in both states loses code lock in 71 of 128 links of the settings
study at ``t_pull`` of 8. ``cn0_pull`` of -88 sits near the edge of what a
signal at -10 dB per sample allows on 256-sample pull-in periods, where
0.2 % of its readings lie below it (1.6 % at -13 dB). At the
reset period of 1,024 samples the settings study (next section) keeps 128
of 128 links, but at ``TRK_PERIODS`` 0x0002080A (``python3
dv/model/trk_schedule_study.py settings --periods 0x0002080A``) it puts 122
of 128 links in track within 30 slots, and 2 of them lose code lock, one
in pull-in and one after a fall back from track. Of the other misses,
three links of one seed spend 2 or 3 slots in track more than ``1/(4G)``
off the true frequency before carrier lock clears, and one reaches track
at slot 30. ``cn0_track`` stays at
-96, 34 above the noise mean at 1,024 samples, where a link at -10 dB per
sample has 1 % of its readings below -86 to -92 (seeds 1 and 2 of the
``cn0`` study).

At the reset settings a link in track loses code lock after 8 full dumps
in a row below ``cn0_track`` (``TRK_LOCK_COUNT[7:0]``), about two slots of
4,500 samples at the reset period. How many full dumps of noise that takes
once its signal disappears depends on where the signal goes and on the
noise that follows it. A full dump of noise is a full period that begins
after the signal has gone.

* When the signal goes between slots and the noise keeps its level, code
  lock falls at the eighth full dump of noise in nearly every case. The
  first dump of the next slot sets ``sig`` from the noise while ``dev``
  still holds the spread of the signal, so the dumps read low.
* When the signal goes within a slot, code lock falls at the eighth or
  ninth. ``sig`` keeps 7/8 of the signal's level on the first full dump of
  noise, which can therefore still read above the threshold.
* When the noise rises as the signal goes, as it does behind a receiver's
  gain control, the first dump of a slot sets ``sig`` from the stronger
  noise, and ``dev`` grows toward the spread of that noise by only 1/8 of
  each deviation on the later dumps of the slot. Dumps then read above the
  threshold for a slot or more, and each of them restarts the count. A link
  whose carrier lock clears meanwhile falls back to pull-in and counts
  against ``cn0_pull``.

``python3 dv/model/trk_schedule_study.py track-loss --trials 4096 --jobs 6``
runs the bit-exact model on one link at 24.6 dB per sample (96 LSB with
4 LSB rms of noise per component) at the reset settings, with a carrier
within half a Doppler step of ``N`` = 1,024 and a whole-chip code delay
without code Doppler, where the spread of a strong signal is only that of
its noise. Slots of 4,500 samples start every 6,000 samples, and the
signal goes 20,000 to 40,000 samples after the link reaches track. Of the
4,096 trials at each rise of the noise, 922 remove the signal between
slots and 3,174 within a slot. No trial kept code lock for 60 slots of
noise.

.. list-table::
   :header-rows: 1

   * - Rise of the noise
     - Full dumps of noise to the loss, signal gone between slots: median,
       99 %, worst
     - Signal gone within a slot: median, 99 %, worst
     - Trials that fell back to pull-in first
   * - 0 dB
     - 8, 8, 13
     - 9, 9, 13
     - 0
   * - 3 dB
     - 8, 14, 17
     - 9, 9, 19
     - 13
   * - 6 dB
     - 8, 18, 26
     - 9, 10, 22
     - 54
   * - 10 dB
     - 9, 21, 27
     - 9, 15, 27
     - 171
   * - 14 dB
     - 12, 25, 35
     - 9, 18, 26
     - 355
   * - 20 dB
     - 14, 28, 30
     - 9, 20, 30
     - 530
   * - 26 dB
     - 15, 26, 33
     - 9, 21, 30
     - 628

So at a steady noise level code lock falls at the eighth full dump of
noise when the signal goes between slots and by the ninth when it goes
within a slot, in all but 3 of 922 and 1 of 3,174 trials, whose worst is
13. For a rise of up to 26 dB it fell within 35 full dumps in every trial,
about nine slots of 4,500 samples at the reset period. These worst counts
are the largest of the trials run, not bounds. A larger rise from 4 LSB
starts to clip the 8-bit samples, and the study does not cover it.

The counts follow the rise rather than the level of the signal. With
``--sigma-before`` 2, 8 and 16 (30.6, 18.6 and 12.6 dB per sample,
``--rises 14``, 1,024 trials each), a rise of 14 dB gives a median of 11
or 12 full dumps and a 99th percentile of 24 or 25 between slots, and a
worst of 22 to 30 within a slot. At a code delay drawn over the chip
(``--fraction -1``, 1,024 trials) the signal's own spread is larger, and a
rise of 26 dB gives a median of 8 and a worst of 30 between slots.

A link at -10 dB per sample whose signal vanishes while it pulls in on
256-sample periods loses code lock within 96 full dumps of its noise,
under six slots of 4,500 samples. The first dumps without the signal read low while ``dev`` still holds the
spread of the signal, so most links lose it at the eighth dump. A link that
comes through those dumps must then see 8 dumps below ``cn0_pull`` in a
row. ``python3 dv/model/trk_schedule_study.py pullin-loss --trials 512``
gives:

.. list-table::
   :header-rows: 1

   * - ``t_pull``
     - Threshold in pull-in
     - Full dumps to the loss: median, 90 %, 99 %, worst
     - Trials over 96 dumps
   * - 8
     - -88 (reset)
     - 8, 23, 56, 81
     - 0 of 512
   * - 8
     - -96 (the tracking threshold)
     - 8, 58, 144, 254
     - 18 of 512
   * - 9
     - -88 (reset)
     - 8, 8, 12, 18
     - 0 of 512
   * - 9
     - -96 (the tracking threshold)
     - 8, 8, 20, 37
     - 0 of 512

On noise alone the pairs measure anything within ``1 / (4 T)``, so
``|freq|`` stays far above ``TRK_FREQ_THR`` and the gate never opens, and
a lost signal never reaches track.

The reset ``FT`` of 29,826 is ``1 / (4 G)`` at ``G`` = 36,000, half the
alias spacing ``1 / (2 G)`` of 1.39e-5 cycle per sample. The reset
``TRK_PLL_THR`` of 0x1000 (1/16 cycle) is about 3.4 times the rms carried
phase of a locked link at -10 dB per sample. The figures below are from
the settings study (next section) at the reset settings, -10 dB per sample
and slots of 4,500 samples in every 36,000:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Block measurement error, rms (``measured`` against the true error)
     - 6.61e-6 cycle per sample
   * - Carried phase of a locked link, rms
     - 0.0184 cycle
   * - Indicator at the floor gain 1/15, rms
     - 1.23e-6 cycle per sample
   * - Probability per slot that a locked link disagrees
     - 1.2e-3 measured (18 of 15,445 blocks); 6.8e-4 from the phase noise
       and 1.6e-8 from the indicator's
   * - Probability per slot that a link one alias spacing off agrees
     - 7.8e-9, from the indicator's noise at the floor gain

With ``lose_run`` of 3 a locked link loses carrier lock on noise about
once in ``1 / (1.2e-3)^3`` slots, and the phase noise dominates. A link one
spacing off reads ``1.39e-5`` on its indicator, ``6.9e-6`` beyond ``FT``,
about 5.6 standard deviations, so it passes the gate test almost never.

Pull-in bound
~~~~~~~~~~~~~

After a handoff at ``N`` of 1,024 the integrator is up to about 5e-5 cycle
per sample off and the indicator starts again. The FLL at ``kf_live`` of 1
halves the error per slot, while the indicator, at gain ``1/slots``, reaches
``slots = n_min`` after 6 slots with about ``6.6e-6 / sqrt(6) = 2.7e-6``
rms, inside the opening threshold ``FT / 2 = 3.5e-6`` once the error has
fallen below about 1e-6. The first gated slot then removes the carried
phase and most of the remaining error, and carrier lock needs ``gain_run``
more agreeing blocks. The expected first slot in track is therefore
``n_min + gain_run - 1 = 8`` slots after the first live slot (slot 8
counting from 0), later by a slot or two where the indicator's noise keeps
the gate shut at ``n_min``, and by ``n_min`` slots or more where a carried
phase past 3/16 cycle shuts the gate and restarts the indicator. The study
measures a median of slot 9 and a worst of 21.

Slot schedule at the reset settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset ``TRK_GAINS`` of 0x12340202 (``kd`` 2, ``kp`` 2, ``ki`` 4,
``ks`` 3, ``kf`` 2, ``kf_live`` 1), ``TRK_PLL_THR`` of 0x1000,
``TRK_LOCK_COUNT`` of 0x3308 (code lock 8 dumps, carrier lock gained after
3 blocks and lost after 3) and ``TRK_FREQ_THR`` of 0xF6007482 (``FT``
29,826, ``n_min`` 6, ``n_floor`` 15) were set with the settings study of
the bit-exact model::

    python3 dv/model/trk_schedule_study.py settings --jobs 3

It runs 16 noise seeds of eight links in turn (128 links), slots of 4,500
samples in every 36,000, 32 LSB at -10 dB per sample, each link handed off
at ``N`` of 1,024 with a residual of up to 1e-4 cycle per sample, for 130
rounds, and prints every link that misses. Its summary:

.. code-block:: text

    settings study: 128 of 128 links in track within 30 slots and held for
      100 slots after, 0 links left track after reaching it
      first slot in track: median 9, worst 21; 0 gate closures and 18
      disagreeing blocks of 15445 in track
      per block in track: frequency measurement error 6.61e-06 rms,
      carried phase 0.0184 cycle rms; indicator at the floor gain 1/15
      1.23e-06 rms
      probability per slot that a locked link disagrees: measured 1.2e-03,
      from the noise 6.8e-04 (phase 6.8e-04, indicator 1.6e-08)
      probability per slot that a link one alias spacing off agrees, from
      the noise: 7.8e-09

The same command runs eight and two links noise-free at the same settings,
and every link tracks and holds.

A link moved a whole number of alias spacings off while in track, with its
carrier phase lined up at every slot start, loses carrier lock and returns
to track at the true frequency. The false-lock study moves link 3 of eight
in turn by 1, 2 and 3 spacings up and down, noise-free on one seed and at
-10 dB per sample on 16 seeds (96 cases), and prints every case with the
slot in which carrier lock clears and the first of ten slots in track within
``1 / (4 G)`` of the true frequency, counted from the move::

    python3 dv/model/trk_schedule_study.py false-lock --jobs 3

.. list-table::
   :header-rows: 1

   * - Case
     - Carrier lock cleared
     - Back in track at the true frequency
   * - One spacing, noise-free
     - 12 slots
     - 18 slots
   * - Two spacings, noise-free
     - 6 slots
     - 12 slots
   * - Three spacings, noise-free
     - 5 slots
     - 11 slots
   * - One spacing, -10 dB (32 cases)
     - 8 to 16 slots
     - 14 to 34 slots
   * - Two spacings, -10 dB (32 cases)
     - 5 to 8 slots
     - 11 to 21 slots
   * - Three spacings, -10 dB (32 cases)
     - 3 to 6 slots
     - 8 to 18 slots

No case gains carrier lock at a wrong alias. A false lock keeps the gate
open until the indicator, at gain 1/15, has moved past ``FT``, and carrier
lock then clears after ``lose_run`` blocks. The closure restarts the
indicator, and the FLL steps until the gate opens again at ``n_min``
blocks. ``--trace`` adds every slot of the moved link after the move: the
state, carrier lock and its count, the indicator in spacings and its
``slots``, the gate and ``sched``, the carried phase of the first dump and
the slot-rate term it gave or whether it was refused, the block's
measurement, the FLL step and the integrator's error in spacings.
``--seeds`` and ``--spacings`` select the cases.

Handoff
-------

The sequencer starts a pass after a detection whose job asks for handoff.
It moves the capture banks to the tracker port and passes the link, ``N``,
``K``, the fold factor ``P`` (``XT_HO_LOG2P``, log2 P), the code
configuration, the detected code phase (chips and 1/256 fraction), the
bin's carrier word and the capture timestamp. The pass
context, with the committed ``AID`` of the link when the pass starts, is::

    chip = chips, frac = fraction << 24, pll_int = bin word, freq = 0,
    rate0 = (2^32 >> log2k) + ((bin word * AID) >>> 32),
    cphase = 0, time = capture timestamp,
    angle_valid = 0, slots = 0, gate = 0, sched = 0,
    sig_valid = 0, dev = 0, cn0 = 0,
    carrier_lock = 0, code_lock = 1, counts = 0, coarse = 1

The store writes the pass context with ``gen + 1`` and ``skipped`` cleared.
The handoff lane reads the ``2(P+1)*N*K`` samples of the capture in sample
order through the tracker memory channel, one sample per cycle, and runs
them as one slot on the pass period ``t_pass = log2 N + log2 K - 2``,
``8(P+1)`` periods of ``N*K/4`` samples (16 at ``P = 1``). Sample ``s`` is
read at the address that the capture layout of the interface specification
gives it: channel ``c``, phase ``i``, position ``m`` in the channel, and
block ``b = m / N`` (0 to ``P``) in lane ``b & 1`` at lane word::

    c*0x1000 + (b >> 1)*(N*K/4) + i*(N/4) + (m mod N)/4

so the pass walks the phases, then the positions of a block, then the
blocks of a channel, then the channels. After each dump the lane does not
start the samples of the next period until ``ho_written`` has marked that
dump finished, so the processor never holds more than one dump of the pass
and the pass loop has the same one dump of delay as the live lane. When
its last dump has been written, the tracker tells the sequencer, which
releases the capture banks. The pass takes ``2(P+1)*N*K`` cycles plus the
work of its ``8(P+1)`` dumps, at most about 70,000 cycles at ``P = 1`` and
``K*N = 16,384``. A folded capture is never longer than that, because
``N*K*P`` is at most 16,384 (49,152 samples at ``P = 2`` and 40,960 at
``P = 4``).

The sequencer refuses a handoff job with rejection reason 15 when
``JOB_STEP_FCW > 2^(31 - log2 N - log2 K)``, a step above ``1/(2*N*K)``
cycle per sample, whose half times the pass period would exceed 1/16
cycle. The rule does not read ``TRK_PERIODS``, and it does not change with
``P``: the pass period stays ``N*K/4`` samples at every fold factor, so the
same step gives the same residual per period. A folded job should use the
smaller step of ``1/(2*P*N*K)`` for its own detection loss, and its
residual per period is then ``P`` times smaller still. Only the number of
periods in the pass grows with ``P``.

A stop during the pass advances ``gen``, so none of the pass's writes is
taken. The lane then either stops reading the capture or finishes the
pass, within ``2(P+1)*N*K`` cycles plus the dump work in either case, and always
raises ``ho_done`` so that the banks are released. The link stays in state
0, and a new job for it is accepted.

Live lane
---------

The sample FIFO takes every beat of the ingress tracker stream that is in a
slot: the 8-bit I and Q, the link, a first mark and a last mark, and the
sample time. When the FIFO is full the beat is dropped, ``TRK_DROPS``
counts it and interrupt 8 fires. The next beat that enters after a drop
carries the first mark, so the lane restarts the slot from the context.
When a slot ends at a beat outside any slot (no last mark), the FIFO
enters an end marker without a sample, which ends the running slot as a
last mark does. A marker that finds the FIFO full is dropped like a beat.

A beat with the first mark ends the running slot. If its link is in state
2 or 3, the lane waits until the loop processor holds no dump of that link,
asks the propagator for the context at the beat's time minus one, loads its
code generator through the jump engine and its NCOs, and takes the slot's
samples from the FIFO. A beat of a link that is not served is read from the
FIFO and dropped. The running slot also ends at a beat with the last mark.
Its last period is dumped, full or short.

A slot start takes about 75 cycles from the first beat to the first
sample taken when the loop processor holds no dump of the link, and up to
about 280 cycles behind two queued dumps and another jump. The FIFO holds
58 entries of 70 bits, the most that fits the 4,096 bits a flop array may
hold outside the RAM wrapper. That covers a slot start at the 40 MS/s input
of the specification (one beat in about 13 cycles) with a wide margin, and
at one beat every five cycles.
Within a slot the lane takes a beat in every cycle, except while both
live entries of the dump queue are full or the answer that the next period
needs has not arrived. The FIFO then fills. When the beats of a
tracked slot arrive faster than the FIFO covers at its start, the FIFO
drops, the slot restarts at the next beat and drops again, so such a slot
is not tracked. ``TRK_DROPS`` and interrupt 8 show it.

The first write of a live dump clears ``coarse``.

Measurements
------------

``time_strobe`` latches the sample counter in the cycle in which it is high,
which is the sample time of the next beat (of the beat accepted in that
cycle, if there is one). For every link in state 2 or 3,
in link order, the propagator moves the context, as it stands when the link
is taken, to the strobe time with its steady rates, and a measurement record is formed and sent
to the record FIFO. A strobe that arrives while the pass of the previous
strobe over the eight links runs is not measured, whether or not a link is
tracked. The pass takes 8 cycles plus the time to form and send each
record. ``TRK_OVERLAPS`` counts such a strobe, and the next measurement
record formed has the overlap flag set. That record belongs to the previous
strobe when its pass still had a record to form.

Ranging accuracy
----------------

Noise-free input of at least 96 LSB amplitude on the 8-bit scale, with zero
code Doppler and a carrier offset that turns the phase (1/8,192 cycle per
sample), is ranged to 1/256 chip at every fractional delay and starting
carrier phase, at ``K`` of 1, 2 and 4. ``make ranging`` runs the bit-exact
model over every delay in steps of 1/256 chip and eight starting carrier
phases, on slots of 8,192 samples back to back at the reset settings, and
takes the worst error of every dump from the seventh slot on:

.. list-table::
   :header-rows: 1

   * - ``K``
     - 96 LSB, turning (worst delay)
     - 127 LSB, turning
     - 96 LSB, static phase
     - 127 LSB, static phase
   * - 1
     - 0.52/256 chip (126/256)
     - 0.23/256
     - 1.24/256
     - 1.14/256
   * - 2
     - 0.26/256 (191/256)
     - 0.11/256
     - 0.61/256
     - 0.50/256
   * - 4
     - 0.07/256 (255/256)
     - 0.07/256
     - 0.30/256
     - 0.26/256

The floor is a property of 8-bit input, not of the loops. At ``K = 1`` a
sample that straddles a chip edge moves by ``2A`` LSB per chip of delay at
an amplitude of ``A`` LSB, and rounding to 8 bits leaves a bias of up to
``1/(4A)`` chip that no averaging removes, exactly 1/256 chip at 64 LSB.
With a static carrier phase the steady samples round the same way in every
code period as well, which gives up to 1.24/256 chip at 96 LSB. A turning
carrier phase dithers that second error away over the DLL's averaging time.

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
   * - ``s_smp_valid``
     - in
     - 1
     - Tracker stream beat from the ingress
   * - ``s_smp_data``
     - in
     - 16
     - ``[7:0]`` I, ``[15:8]`` Q, before requantization
   * - ``s_smp_link``, ``s_smp_active``, ``s_smp_first``, ``s_smp_last``
     - in
     - ``LINK_W``, 1, 1, 1
     - Link, in slot, first and last beat of the slot
   * - ``s_smp_time``
     - in
     - 48
     - Sample time of the beat
   * - ``sample_count``
     - in
     - 48
     - Ingress sample counter, for the strobe time
   * - ``time_strobe``
     - in
     - 1
     - Measurement strobe
   * - ``s_ho_valid``
     - in
     - 1
     - Handoff command, one cycle
   * - ``s_ho_cmd``
     - in
     - ``XT_HO_W``
     - Handoff command fields (``xt_defs.vh``)
   * - ``ho_done``
     - out
     - 1
     - The pass has finished, capture banks may be released
   * - ``mem_req``, ``mem_addr``
     - out
     - 1, 17
     - Tracker memory channel, read only
   * - ``mem_rdata``
     - in
     - 32
     - Read data, three cycles after the request
   * - ``m_jreq_valid``, ``m_jreq_ready``
     - out/in
     - 1
     - Jump engine request
   * - ``m_jreq_cfg``, ``m_jreq_phase``
     - out
     - 80, 25
     - Code configuration and target chip
   * - ``jresp_valid``, ``jresp_state``
     - in
     - 1, 25
     - Jump engine answer
   * - ``trk_cfg``
     - in
     - ``LINKS*XT_TRK_CFG_W``
     - Committed tracking settings of every link
   * - ``stop_valid``, ``stop_link``
     - in
     - 1, ``LINK_W``
     - Stop tracking a link
   * - ``link_state``
     - out
     - ``3*LINKS``
     - State of every link
   * - ``link_status``
     - out
     - ``LINKS*XT_TRK_STATUS_W``
     - Lock flags, coarse flag and C/N0 of every link
   * - ``m_rec_valid``, ``m_rec_ready``
     - out/in
     - 1
     - Measurement record to the record FIFO
   * - ``m_rec_data``
     - out
     - 256
     - Record, beat 0 in ``[63:0]``
   * - ``drop_pulse``, ``overlap_pulse``, ``lost_pulse``
     - out
     - 1
     - Sample dropped, strobe overlapped, code lock lost

Link count
----------

The number of link contexts is the module parameter ``LINKS`` of
``xt_trk``. Its default is ``XT_LINKS`` (8), the size that ``xt_top``
uses. It sizes the context store, the per-link ports, the pending flags of
the dump queue and the strobe walk, which takes links 0 to ``LINKS-1``. The
parameter ``LINK_W`` follows it by default (3 bits for five to eight links,
2 for three or four, 1 for one or two) and sets the width of
``s_smp_link``, ``stop_link`` and the link field of the sample FIFO. The
handoff command, the dumps, the loop answers and the measurement records
keep their 3-bit link fields, with the link zero-extended. Every link index
that reaches the unit must be below ``LINKS``.

The two lanes and the loop processor do not depend on the link count, so
at one link the tracker synthesized to about 66,300 cells against about
81,600 at eight, before the frequency indicator. With it,
``tools/synth_unit.sh xt_trk`` gives 82,550 cells at eight links, with the
context store in 3,784 flops and no macro. The tracker is laid out by its
modules at eight links (``syn/README.rst``). The unit tests that track a
single link also run at ``LINKS`` of 1 (``dv/unit/trk_small``).

Reset
-----

Reset moves every link to state 0, empties the FIFO and the dump queue,
stops both lanes without a dump and abandons a running pass without
``ho_done``. The sequencer's reset releases the banks at the same time.
