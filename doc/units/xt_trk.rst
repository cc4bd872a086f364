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
   * - ``xt_trk_loop``
     - Dump queue and loop processor: CORDIC, discriminators, filters,
       lock detectors and C/N0
   * - ``xt_trk_ctx``
     - Context store of eight links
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
command (``TRK_CMD``) moves a link to state 0 at once from any state. A
context write for a link in state 0 or 4 is discarded, so a handoff pass or
a live slot that is still running for a stopped link ends normally but
changes nothing.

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
   * - ``rate``
     - 34
     - Code rate of the next periods, unsigned, chips per sample times
       ``2^32``
   * - ``rate0``
     - 34
     - Steady code rate, the carrier-aided rate of ``pll_int`` without the
       DLL term
   * - ``cphase``
     - 32
     - Carrier phase, cycles times ``2^32``
   * - ``fcw``
     - 32
     - Carrier frequency, signed, cycles per sample times ``2^32``
   * - ``time``
     - 48
     - Sample time at which the phases hold
   * - ``pll_int``
     - 32
     - PLL integrator, signed, same unit as ``fcw``
   * - ``angle``, ``angle_valid``
     - 16, 1
     - Prompt angle of the previous full dump of the same slot
   * - ``ind``
     - 16
     - Filtered phase-lock indicator, unsigned, cycles times ``2^16``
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
     - Carrier lock state and its disagreement counter
   * - ``code_lock``, ``code_count``
     - 1, 8
     - Code lock state and its disagreement counter
   * - ``coarse``
     - 1
     - The state comes from a handoff pass alone
   * - ``cfg``
     - 80
     - Code configuration of the link (taps, degree, initial state,
       length), taken from the job that handed off
   * - ``log2k``
     - 2
     - ``log2 K`` of that job

The nominal code rate is ``2^32 >> log2k``. The code rate always follows
the carrier-aided rule::

    aid  = (fcw * AID) >>> 32          (fcw signed, AID unsigned, product [65])
    rate = (2^32 >> log2k) + aid + dll (mod 2^34)

where ``dll`` is the DLL term of the last full dump (zero at handoff).
``rate`` and ``fcw`` hold the proportional corrections of the last dump,
which are meant for the next periods of the running slot only. Applied
across a slot gap of many periods they would move the phases many times
too far, so every propagation and every slot start uses the steady values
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
taken when the period starts: the pull-in period ``TRK_PULL`` in states 1
and 2, and ``TRK_PERIOD`` in state 3. The lane dumps at the end of each
period and at the end of the slot or pass. A dump of ``T`` samples is full,
and carries the six means::

    m = (sum + 2^(t-1)) >>> t         (signed, [32])

A dump of fewer samples is short. A slot or pass that ends on a period
boundary ends with that full dump and no short one. Every dump also carries the link, the
lane, the number of samples, the sample time after its last sample, and the
phases ``P`` and ``theta`` of the sample after its last one.

Updates
~~~~~~~

The loop processor answers every full dump with new values of ``rate``,
``fcw`` and the state. A lane applies the answer to dump ``k`` when period
``k + 2`` starts, so periods 0 and 1 of a slot run on the context's values,
and period ``k + 2`` runs on the answer to dump ``k``. The state decides the
length of that period. The loop processor answers within 512 cycles of a
dump, and a period is at least 1,024 samples, so the answer is always there
in time.

Loop processor
--------------

Dumps from both lanes wait in a queue of four and are served in arrival
order, one at a time. The processor reads the link's context and the link's
settings as they stand when it takes the dump, and writes the context when
it finishes.

A short dump writes ``chip``, ``frac``, ``cphase`` and ``time`` from the
dump, clears ``angle_valid`` and changes nothing else.

A full dump runs the steps below and then writes the phases and time from
the dump, together with every field it computed.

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
    dphi     = fold(a - angle)             only when angle_valid

``trunc`` rounds toward zero, and the quotient is formed by shift and
subtract, 15 bits. ``q / 32768`` is the code phase error in chips. Both
products change sign together under a data transition, so ``q`` does not.

Loop filters
~~~~~~~~~~~~

With the settings ``kd``, ``kp``, ``ki`` and ``kf`` of ``TRK_GAINS`` and the
dump's ``t``::

    dll     = (q << 17) >>> (t + kd)
    pll_int = pll_int + ((phi << 16) >>> (t + ki))
    pll_int = pll_int + ((dphi << 16) >>> (t + kf))   pull-in states with angle_valid
    fcw     = pll_int + ((phi << 16) >>> (t + kp))
    rate    = (2^32 >> log2k) + ((fcw * AID) >>> 32) + dll
    rate0   = (2^32 >> log2k) + ((pll_int * AID) >>> 32)
    angle   = a,  angle_valid = 1

``pll_int`` and ``fcw`` wrap at 32 bits. In state 3 the FLL term is not
added.

The FLL reads a phase change of more than 1/4 cycle per period as its
alias, and the Costas error folds at the same point. After a handoff the
frequency error can be half a Doppler step, so a handoff job must keep the
step times the pull-in period at 1/8 cycle or less (rejection reason 15),
which leaves the FLL a residual of at most 1/16 cycle per period. Because
an answer takes effect two periods after its dump, an FLL gain of 1/2
(``kf`` of 1) rings and can grow, and the reset gains use ``kf`` of 2.

Lock detectors
~~~~~~~~~~~~~~

::

    ind = ind + ((|phi| - ind) >>> 3)
    sig = mp and dev = 0                            when not sig_valid,
                                                    or on a live dump with coarse set
    sig = sig + ((mp - sig) >>> 3),
    dev = dev + ((|mp - sig_old| - dev) >>> 3)      otherwise
    cn0 = 2 * lg(sig) - 2 * lg(dev) - 16 * t        (signed, [16])

``sig_old`` is ``sig`` before this dump. The handoff pass correlates
4-bit samples and the live lane 8-bit ones, so the first live dump starts
the filters again rather than read the change of scale as noise. ``lg(v)`` is 16 times the position
of the leading one of ``v`` plus the four bits below it (``lg(0) = 0``,
``lg(1) = 0``, ``lg(3) = 24``). ``cn0`` is the signal-to-noise ratio per
sample in units of 1/16 of a factor of two, so ``3.0103 * cn0 / 16`` dB plus
``10 log10`` of the sample rate gives C/N0 in dB-Hz within about 1 dB.

A detector keeps a lock bit and a disagreement count. A dump agrees with
carrier lock when ``ind < TRK_PLL_THR`` and with code lock when
``cn0 >= TRK_CN0_THR``. A dump that agrees with the lock bit clears the
count. A dump that disagrees increments it, and when the count reaches
``TRK_LOCK_COUNT`` the lock bit flips and the count clears.

The state then follows the locks, in this order:

* code lock fell in this dump: state 4 (lost), interrupt 4 (lock lost);
* state 2 and carrier lock set: state 3;
* state 3 and carrier lock clear: state 2 (FLL fallback).

In state 1 the locks are updated but the state stays 1 and no interrupt
fires. The last dump of the pass, full or short, then moves the link to
state 4 with interrupt 4 if code lock is clear, to state 3 if carrier lock
is set, and to state 2 otherwise. The period of the next periods follows
the new state. The FLL term is added in states 1 and 2, and the lock
comparisons use ``ind`` and ``cn0`` after this dump's update.

Handoff
-------

The sequencer starts a pass after a detection whose job asks for handoff.
It moves the capture banks to the tracker port and passes the link, ``N``,
``K``, the code configuration, the detected code phase (chips and 1/256
fraction), the bin's carrier word and the capture timestamp. The pass
context, with the committed ``AID`` of the link when the pass starts, is::

    chip = chips, frac = fraction << 24, fcw = pll_int = bin word,
    rate = rate0 = (2^32 >> log2k) + ((bin word * AID) >>> 32),
    cphase = 0, dll = 0, time = capture timestamp,
    angle_valid = 0, ind = 0, sig_valid = 0, dev = 0, cn0 = 0,
    carrier_lock = 0, code_lock = 1, counts = 0, coarse = 1

The handoff lane reads the ``4*N*K`` samples of the capture in sample order
(sample ``s`` at the address given by the capture layout of the interface
specification) through the tracker memory channel, one sample per cycle,
and runs them as one slot. When its last dump has been written, the
tracker tells the sequencer, which releases the capture banks. The pass
takes ``4*N*K`` cycles plus the dumps of its last period, at most about
70,000 cycles at ``K*N = 16,384``.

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
Within a slot the lane takes a beat in every cycle. When the beats of a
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
to the record FIFO. A strobe that arrives while the records of the previous
strobe are still being formed is not measured. ``TRK_OVERLAPS`` counts it
and the next measurement record formed has the overlap flag set.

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
     - 3, 1, 1, 1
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
     - ``8*XT_TRK_CFG_W``
     - Committed tracking settings of every link
   * - ``stop_valid``, ``stop_link``
     - in
     - 1, 3
     - Stop tracking a link
   * - ``link_state``
     - out
     - 24
     - State of every link
   * - ``link_status``
     - out
     - ``8*XT_TRK_STATUS_W``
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

Reset
-----

Reset moves every link to state 0, empties the FIFO and the dump queue,
stops both lanes without a dump and abandons a running pass without
``ho_done``. The sequencer's reset releases the banks at the same time.
