Formal proofs
=============

A few properties are hard to reach in simulation because they depend on a
rare alignment of requests, owners, resets or counters. They are proved with
SymbiYosys on the RTL, at the full size where the proof closes and at a
reduced size where it does not. Each property is written once, as a
concurrent assertion of one clocked expression in a checker under
``dv/sva/xt_*_formal_sva.sv``, or for the excision stage in its own checker
``dv/sva/xt_seq_excise_sva.sv``. The same checker is read by the proof and
can be bound into a simulation, so a property that the proof relies on is
also checked in every test that adds the checker to its file list.

Running the proofs
------------------

Run every proof from the repository root with::

    make formal

which calls ``python3 dv/formal/run.py --suite $(SUITE) --jobs $(JOBS)``.
With ``SUITE=ci``, the default and the scope of ``make ci``, the runner
leaves out the proofs of ``dv/formal/regress_only.txt``, each line of which
gives a regular expression on the proof name and its reason. Only
``mem_read`` is listed, so ``make ci`` runs every other proof and ``make
regress`` (``SUITE=full``) runs them all. Add ``--filter REGEX`` to run
some proofs, ``--jobs N`` to give the runner ``N`` cores (all cores by
default) and ``--timeout S`` to change the limit of one task (900 s by
default). The runner starts every task of every proof in parallel, one task
per core. That includes a k-induction task, whose base case and step run at
once but keep only about 1.2 to 1.7 cores busy. Inside ``make ci`` and
``make regress`` it takes these cores from the slots that the stages share
(``doc/verification.rst``, "Running the tests"). It starts the longest
tasks first, by the times of the last run kept in ``times.json`` beside the
work folders, and without them by the processor seconds in ``run.py``
(the table below). Each task works in a folder of its own,
``$XT_BUILD/formal/<folder>/<proof>_<task>`` (``build/formal/...`` when
``XT_BUILD`` is not set), because tasks that share one status database
remove it under each other.

The runner prints the engine and the kind of each proof as it starts, each
task's result, wall time and processor time as it ends, then for each proof its result, its kind
(unbounded, or bounded at a stated depth) and its wall time, the total wall
time and ``N passed, N failed``. A proof passes only when every task passed.
A failed assertion, an undecided result, an error and a time-out all count
as failed. The runner sets ``TMPDIR`` to ``/tmp`` when it is unset or long,
because the solver can stall on a long one.

Each folder holds the harness (``<proof>_formal.sv``) and the ``.sby``
file. The harness instantiates the unit and the checker, holds reset in
the first cycle, lets every input, including ``rst_n`` afterwards, take any
value, and states the assumptions that the unit's specification places on
its environment.

Reading the checkers in simulation
----------------------------------

A checker binds itself to its unit when ``FORMAL`` is not defined, so you
add it to a test by listing the file after the unit's own checker. A
checker that follows one chosen item (a record or a word) picks it with a
free input in the proof and with an LFSR in simulation, and the sequencer
checkers follow every buffer and every link in simulation. The rules that a
proof assumes of the unit's neighbours (named ``r_*``) are assertions in
simulation, so every test checks that the real neighbours keep them. The
sequencer's unit tests and the tracker's unit tests list the three newer
checkers. The excision stage's checker is bound by
``dv/sva/xt_seq_excise_bind.sv``, which its proof reads too, and the
sequencer's unit tests and every top-level test list both files.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
   * - ``dv/sva/xt_mem_formal_sva.sv``
     - ``xt_mem``
   * - ``dv/sva/xt_csr_rec_fifo_formal_sva.sv``
     - ``xt_csr_rec_fifo``
   * - ``dv/sva/xt_codegen_jump_formal_sva.sv``
     - ``xt_codegen_jump``
   * - ``dv/sva/xt_ingress_formal_sva.sv``
     - ``xt_ingress``
   * - ``dv/sva/xt_trk_fifo_formal_sva.sv``
     - ``xt_trk_fifo``
   * - ``dv/sva/xt_seq_banks_formal_sva.sv``
     - ``xt_seq_banks``
   * - ``dv/sva/xt_seq_excise_sva.sv``
     - ``xt_seq_excise``
   * - ``dv/sva/xt_seq_formal_sva.sv``
     - ``xt_seq``
   * - ``dv/sva/xt_trk_gen_formal_sva.sv``
     - ``xt_trk_ctx``

Proofs
------

The processor seconds are those of one run of every proof on two cores of
the shared machine, with the tasks of all proofs sharing them. A proof's
time varies by a factor of a few from run to run. ``mem_read`` runs in
``make regress`` only.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Kind
     - Processor seconds
   * - ``mem_access``
     - ``xt_mem``, 16 channels, 28 banks, free bank read data, 4 data bits
       and 2 row bits per request, one task per bank (28 tasks)
     - smtbmc yices
     - unbounded, k-induction at depth 5
     - 439 (28 tasks of 11 to 21)
   * - ``mem_read`` (``make regress`` only)
     - As ``mem_access``, one task per channel and one for ``err_pulse``
       (17 tasks)
     - smtbmc yices
     - unbounded, k-induction at depth 5
     - 496 (16 tasks of 16 to 26, ``err_pulse`` 118)
   * - ``rec_fifo``
     - ``xt_csr_rec_fifo``, 8 records of 4 beats, 2-bit beats
     - abc pdr
     - unbounded
     - 36
   * - ``jump``
     - ``xt_codegen_jump``, full size
     - abc pdr
     - unbounded
     - 307
   * - ``ingress``
     - ``xt_ingress``, full size, ``log2 N`` 10 to 13
     - abc scorr, pdr
     - unbounded
     - 43
   * - ``ingress_small``
     - ``xt_ingress`` with ``N`` = 4 (``log2 N`` = 2), ``K`` of 1, 2 or 4
     - smtbmc yices
     - bounded, depth 40
     - 93
   * - ``trk_fifo``
     - ``xt_trk_fifo`` with 4 entries (``DEPTH`` 4; 58 in the design)
     - abc pdr
     - unbounded
     - 30
   * - ``seq_banks``
     - ``xt_seq_banks``, full size, every job size
     - abc scorr, pdr
     - unbounded
     - 24 (alone, with a second run beside it)
   * - ``seq_excise``
     - ``xt_seq_excise``, full size, every job size and fold factor, and
       ``N`` = 4
     - smtbmc yices
     - unbounded, k-induction at depth 6
     - 5
   * - ``seq_excise_cover``
     - As ``seq_excise``, every pass, the end and a stop reached, the end
       of a job at ``P = 2``, an inverse frame at ``P = 4`` and a frame of
       channel 1 other than frame 0 before channel 2 is captured
     - smtbmc yices
     - cover, depth 64
     - 142
   * - ``seq_states``
     - ``xt_seq`` with free walker, arithmetic and budget flag, jobs of
       one to three steps and bins on two links
     - abc pdr
     - unbounded
     - 37
   * - ``seq_visits``
     - As ``seq_states``, without the answer times
     - smtbmc yices
     - unbounded, k-induction at depth 3
     - 14
   * - ``trk_gen``
     - ``xt_trk_ctx``, full size, one task per link (8 tasks)
     - abc pdr
     - unbounded
     - 138 (8 tasks of 16 to 18)

A task of a proof checks the assertions of one bank or one channel (the
macros ``XT_MEM_FORMAL_GROUP``, ``XT_MEM_FORMAL_BANK`` and
``XT_MEM_FORMAL_CHANNEL`` select them, and without them the checker holds
every assertion), and
the runner counts the proof as passed only when every task passed. The
memory proofs are split this way because one solver call over all 101
assertions did not finish in 10 minutes, while one bank takes under a
minute. The ingress and bank map proofs run a sequential simplification of
the model (``scorr``) before pdr. Without it the ingress run took from 3 s
to over 900 s and the bank map run from 54 s to over 900 s, depending on
the load of the machine, because pdr gives each assertion a
time slice in turn. The proofs at a reduced width
rely on the RTL treating every data and row bit alike (each is the same
AND-OR of the grant), so a wider word adds no behaviour. The bounded proof
covers every trace of 40 cycles from reset. That includes every complete
capture at ``N`` = 4 with ``K`` of 1 or 2 (16 or 32 beats), but a capture
with ``K`` = 4 (64 beats) is only checked up to cycle 40.

Every checker was shown to catch a planted fault before it was trusted: a
channel 0 that ignores the owner (``a_bank_access``), a FIFO that advances
its read slot a beat early (``a_tracked_data``), a reversed grant priority
(``a_priority``), a 64-cycle limit lowered to 8 (``a_response_in_time``),
a capture address moved past the region (``a_write_region``), a
``cap_drop`` that also pulses with ``cap_done`` (``a_end_once``), a refusal
of capture starts one cycle too short (``a_start_spacing``) and, for
the sample FIFO, a restart mark that a marker clears
(``a_tracked_first``), a marker flag copied from the last mark
(``a_tracked_marker``), a marker that keeps the beat's data
(``a_tracked_data``), a head that advances without ``m_ready``
(``a_head_hold``), a FIFO that reports full one entry early
(``a_drop_full``) and a ``m_valid`` raised by an input beat
(``a_valid_count``). For the bank map, an engine that takes a bank while
readers remain (``a_engine_no_reader``), a buffer offered before it is
written (``a_ready_written``), a map with the channel and phase of ``K`` =
2 swapped (``a_engine_granted``, ``a_engine_writing``) and an engine that
gives a bank back at any written frame (``a_engine_held``). For the job
state machine, an end state that waits on an input that can stay high
(``a_state_bound``), a ``cap_drop`` left unanswered when it comes with
``cap_start``, so the job waits in ``S_CAPTURE`` (``a_state_bound`` in
``seq_states``), and a cursor that steps by two (``a_visit_order``, in
the proof and in ``seq_order_k1_kept``). For the visits across parks, a
saved flag that a save clears, so a resumed pass starts again at its first
cell (``a_pass_first``), and a park that does not step the cursor, so the
resumed pass visits the cell before the park again (``a_pass_cursor``).
With either fault ``seq_visits`` no longer passes. For the aborts, a single
pending abort in place of one per link, which loses one of two aborts in
consecutive cycles and takes an abort sent in the cycle after its emit a
second time (``a_abort_waiting``, in a bounded run at depth 9). For the context store, a loop
write taken without the generation (``a_gen_rule``, ``a_stale_ignored``), a
stop that keeps the generation (``a_gen_rule``), a pass rewrite taken
without its generation (``a_rewrite_stale``) and a loop write taken on a
closed link (``a_taken_current``). Note that
a clocked assertion is checked one cycle after the values it samples, so a
bounded proof needs a depth one larger than the cycle of the event.

Shared memory
~~~~~~~~~~~~~

The harness replaces ``xt_ram_sp`` with a model whose read data is free in
every cycle (``dv/formal/mem/xt_ram_abstract.v``), so the crossbar is
proved with its 16 channels and 28 banks for any bank contents. Requests
carry 4 free data bits and 2 free row bits, and the other bits are zero.
The checker computes, from the ports in the request cycle, which channel
each bank must serve (the lowest channel of the owner port that addresses
it) and delays that by two cycles. It asserts that a bank is enabled
exactly when that channel exists, with that channel's write enable, row
and data, so a bank is never written by a channel whose port does not own
it, and a bank receives at most one access per cycle (a merge of two
channels would change the row or data). It asserts that ``ch_rdata`` of
every channel, three cycles after its request, equals the data of the bank
that served its read and is zero for a blocked read, a write or no
request, and that ``err_pulse`` equals the set of ports with a blocked
access two cycles after the request.

Record FIFO
~~~~~~~~~~~

``xt_csr_rec_fifo`` is proved with its eight records of four beats and
2-bit beats. The data width does not take part in any control decision.
The checker counts held records and the beat within the head record. It
asserts that ``s_rec_ready`` and ``tvalid`` follow that count, that
``tvalid`` stays high within a record, that ``tlast`` marks exactly the
fourth beat, and that ``tdata`` and ``tlast`` are zero without ``tvalid``.
It follows one arbitrary accepted record, counts the records ahead of it,
and asserts that it stays held until its turn and that each of its beats
leaves with the data it was written with. Because the record is arbitrary,
no record is lost, duplicated, reordered or sent in part.

Jump engine
~~~~~~~~~~~

The harness constrains each client as the unit page states: a client holds
``valid``, its configuration and its phase until ``ready`` and has one
request outstanding. The configuration and the phase are otherwise free,
including configurations outside the supported ranges. The checker asserts
at most one grant and one response per cycle, a grant only to a valid
request, the lowest index first, a response only to a client with a request
outstanding, and the response no later than 64 cycles after the grant.
Together these give exactly one response per grant.

Sample ingress
~~~~~~~~~~~~~~

The harness keeps ``cap_log2n`` and ``cap_log2k`` legal in every cycle. The
checker asserts that ``s_axis_sample_tready`` equals ``rst_n``, that a write
request has ``m_mem_we`` set and lies inside an open capture (from
``cap_start`` to its ``cap_done``, ``cap_drop`` or ``cap_abort``) and inside
its region (lane word address below ``N*K/2`` for the ``N`` and ``K`` of the
capture), that ``cap_done`` and ``cap_drop`` come only inside a capture and
never together, that no capture starts while one is open, and that no
``cap_start`` comes in the four cycles after a ``cap_start``, so a capture
dropped at once never lets a second one start for the same arming. At the reduced
size it also follows one arbitrary word address and asserts that a capture
writes it at most once, and exactly once by ``cap_done`` when it lies inside
the region.

``cap_half`` must come with a write inside an open capture, at most once per
capture, never with ``cap_done`` or ``cap_drop``, and before every
``cap_done``. After it every write goes to lane bank 1 (channel 2), and at
the reduced size every word of channel 1 inside the region has been written
exactly once by ``cap_half``.

Tracker sample FIFO
~~~~~~~~~~~~~~~~~~~

Every input of ``xt_trk_fifo`` is free, including beats that carry a first
or last mark outside a slot. The checker classifies each stream beat as the
unit page does (a beat in a slot, an end marker, or neither), counts the
held entries, and asserts that ``m_valid`` follows that count, that a
stalled head keeps ``m_valid`` and every output field until ``m_ready``, and
that ``drop_pulse`` follows exactly the beats and markers that found the
count at ``DEPTH``. It follows one arbitrary entry that enters and asserts that it
stays held until its turn and leaves with the data, link, time and last
mark it entered with, with the first mark of its beat or of a drop since
the last beat that entered, and with the marker flag exactly when it is an
end marker. Because the entry is arbitrary, the output is the input stream
in order without the dropped entries, with nothing lost or duplicated.

The proof runs at 4 entries through the unit's ``DEPTH`` parameter. At
the full 58 entries the design has over 4,000 latches after the memory is
mapped and the engine does not converge within the runner's time-out. The
pointers wrap at ``DEPTH - 1`` at every depth, so the reduced unit runs the
same logic. The same checker is bound at 58 entries in the tracker's unit
and top-level tests.

Sequencer bank map
~~~~~~~~~~~~~~~~~~

Every input of ``xt_seq_banks`` is free, within the rules that the
sequencer keeps: a job size that is legal and fixed while the buffers are
on, frame events only while they are on and at least three cycles apart,
one write of a buffer at a time, its end only after its start, a product
frame only for a buffer that the unit reports ready, at most three readers
of a buffer in flight, no write or reader left when the buffers are turned
off, and a clear only with the buffers off. The checker computes from the
frame base addresses which banks hold each X buffer and each replica slot,
follows the write and the readers of every buffer, and asserts that the two
lanes of a bank have the same owner, that the capture banks belong to the
port of the capture, the banks of a buffer in use to the engine or the
product and every other bank to no port.

The two capture banks of a lane have their own owner inputs, one for
channel 1 (lane bank 0) and one for channel 2 (lane bank 1). Their rules are
the sequencer's moves: an owner is none out of reset and then moves only
from none to the ingress, between the ingress and the wipe, from the wipe
to the tracker, or back to none, and channel 1 differs from channel 2 only
by being at the wipe while channel 2 is at the ingress. The checker asserts
that each capture bank belongs to the port of its own input, that every
owner change of a capture bank is one of those moves, and that channel 2
is never ahead of channel 1. The same three owner checks are asserted on
the sequencer's ``bank_owner`` in every simulation (``dv/sva/xt_seq_sva.sv``),
which also asserts that lane bank 0 goes to the wipe only after
``cap_half``, lane bank 1 only after ``cap_done``, and that the two move
together for a job without excision. It asserts that the engine owns a
bank only while the write of its buffer is open and no reader is in
flight, that it keeps the bank until the write has ended, that it gets the
bank two cycles after the last reader has left, and that a buffer offered
to readers is written, not being rewritten, owned by the product and, for
a replica slot, tagged with the step that was written last.

The excision map is proved in the same run. Its inputs are free too, within
the rules of the excision stage: the map is on only with the buffers on and
no search frame, write or reader in flight, excision frames are reported
written only while it is on, and the writer is handed only buffers of the
job's ``3K`` frames, none while the map is off. The checker asserts that
while the map is on, the capture banks still belong to the port of the
capture, that the bank (or the two banks at N = 8,192) of every frame
buffer in use belongs to the engine exactly while the stage hands it the
buffer and to the product port otherwise, that the other banks belong to no
port, and that the frame buffers of every legal job size fit the twelve
banks above the capture. The moves of the stage that drives ``excise_engine``
and the capture's return to the ingress port are proved on their own
(``seq_excise``, below).

The two job proofs run only jobs without excision, and assert that the
excision stage stays idle, so the induction can use it.

Sequencer jobs
~~~~~~~~~~~~~~

Both proofs run ``xt_seq`` with its job store, cursor, bank map and state
machine, and replace three parts by free values (files in
``dv/formal/seq_job``, which holds both proofs): the frame walker, whose
``input_idle`` and ``drained`` are free, the activation arithmetic, whose ``ready`` and
replica mode are free, and the budget counter, whose ``spent`` flag is free,
so a search can be parked after any cell. Jobs have ``N`` = 1,024, ``F`` =
4, ``Nth`` = 2 and ``K`` = 1, steps of 1,024 chips, one to three steps and
one to three bins, on links 0 and 1. Submissions, aborts, capture starts,
ends and drops, memory errors, cell results, candidates and verification
results are free, within the rules of the neighbours: one submission at a
time (the register block holds every write until the answer), a capture start only when armed
(or in the cycle of the ``cap_abort`` that cancels it), and one end per capture, which is a drop
when it comes with the start, a cell result in ``S_SEARCH`` only when the cursor has
settled, and a verification result only after a grant.

The ``seq_visits`` proof follows one link chosen freely. From the
acceptance of its job to its final result, it computes the cell that the
pass must visit next, in the order of the unit page (every step of a bin,
then the next bin), and asserts that every cell result taken (a result in
``S_SEARCH`` that is not a candidate, or the end of a verification) is taken
at that cell with the cursor at rest, that no cell beyond the grid is
taken, and that a pass ends not found only after its last cell. The proof
is unbounded, by k-induction at depth 3, so it holds across any number of
parks and resumes, capture drops, false alarms, aborts and memory errors
of either link, and resets, all of which the free inputs and the free
budget flag produce in any order.

Induction needs the checker to state what the job store and the cursor
hold between visits. These invariants are assertions of the same task, so
they are proved together with the visit order:

- The pass lasts exactly while the link state is queued or active, and the
  stored entry holds the job's step, span and bin count.
- A pass that has not been visited since its acceptance or its last save is
  at its first cell when its saved flag is clear, and otherwise its saved
  cursor holds the next cell (step index, bin index and chip reach).
- The cursor holds the next cell of the link that last set it, apart from
  the cycle of a step in flight and after the last cell or a detection.
- An active job equals its stored entry, with the saved flag and the saved
  cursor read at the pick, and the cursor is set for it in every state that
  visits or saves.
- The job store and the state machine agree: a result is written to the link
  state in the next cycle, a job is accepted only for a link without a
  queued or active job, a pending abort is for a queued job that is not active,
  submissions are answered three cycles later one at a time, every state
  holds only the outcomes it can reach, and the cursor moves only in the
  states that set it or step it.

An abort is free in every cycle and may name any link. The ``seq_visits``
proof also follows the aborts of the chosen link. An abort that finds a
queued job, judged on the state being written in that cycle when the write
names the link, owes the link one aborted result. The checker asserts that
the owed abort stays pending until that result and its job is never picked
meanwhile (``a_abort_pending``), that the next result of the link is the
aborted one (``a_abort_result``), and that every result of the link ends an
open job, so no job gets two results (``a_result_once``). A pending abort
is emitted in every cycle in which the state machine neither ends a job nor
starts or drops a capture and no result was written in the cycle before
(``a_abort_emit``). With the state bound of ``seq_states`` that limits its
wait, and simulation asserts the limit of ``8 + 2 * 8`` cycles
(``a_abort_time``).

Checker registers (the age of a submission, the link that last set the
cursor and the moved flag of each pass) stand in for history that
induction cannot see. A pass
counts as ended, and not restarted, when a job is accepted for its link in
the cycle in which an earlier result of that link is written, because the
result then overwrites the accepted state.

The ``seq_states`` proof adds the answer times of the neighbours (capture end 8
cycles after the start, activation arithmetic 6 cycles after the capture
start, cell result 8 cycles after the previous one or the start of the
search, ``input_idle`` 4 cycles after the walker stops, ``drained`` 6 cycles
after the flush, verification result 8 cycles after the grant, and
``input_idle`` and ``drained`` kept while the walker is stopped) and asserts
that every state of the job state machine is left, or the next cell
visited, within the time of the neighbour it waits for:

.. list-table::
   :header-rows: 1

   * - State
     - Left within (cycles)
   * - ``S_CAPTURE``
     - capture end, 8
   * - ``S_PREP``
     - activation arithmetic, 6
   * - ``S_SEARCH``
     - next cell result, 8
   * - ``S_STOP``
     - walker idle, 4
   * - ``S_DRAIN``
     - three steps, the 63-cycle quiet time after an abort and the drain, 72
   * - ``S_VERIFY``
     - verification result, 8
   * - ``S_QUIESCE``
     - quiet time, 64
   * - every other state except ``S_IDLE`` and ``S_ARMED``
     - 4

``S_ARMED`` waits for a slot of the link, which has no bound. Each state is
entered at most once between two visits, so with every cell visited once
an activation of a pass of ``C`` cells ends or yields within ``C + 1`` times
the sum of these times (the checker's ``T_SEGMENT``) after its capture
start. Simulation asserts that bound in every unit test
(``a_job_bound``, ``a_segment_bound``), with the answer times of the
specification: a capture of ``4NK`` samples at one in 16 cycles, a cell of
at most 16 frames ``N`` cycles apart plus 4,096 cycles, four frames in
flight, eight verifier passes and 208 cycles of activation arithmetic.

Sequencer excision stage
~~~~~~~~~~~~~~~~~~~~~~~~

``seq_excise`` proves ``xt_seq_excise`` alone at full size, for every legal
job size and also at ``N`` = 4. The stage uses ``N`` only for the spacing of
its forward frames and for the two-bank buffers of ``N`` = 8,192, so the
small size adds traces and removes none, and it lets the cover run reach the
end of an activation within 64 cycles. Every other input is free, within
these rules of the stage's neighbours:

- ``start`` comes only while the stage reports ``idle``, and the job size
  is held from ``start`` until the stage is idle again.
- ``cap_complete`` never falls while the stage is active or starting.
- The wipe takes a preparation (``s_prep_ready``) only when it holds none of
  the stage's, and raises ``s_prep_done`` only while it holds one. A
  preparation is held from its handshake to the next ``m_go`` or
  ``m_flush``.
- The engine reports excision frames written in the order they entered it,
  each after its last input beat, with the frame's phase, frame number and
  ``inverse`` bit in the descriptor.
- While the stage is active, a scan or pack pass ends (``s_done[1]``,
  ``s_done[3]``) only after it was issued.

Command readiness, the last input beats, ``stop`` and ``s_done[0]`` and
``s_done[2]`` are free in every cycle. The checker follows the activation
from the ports alone: it counts the forward frames sent, past the engine
input and written, the scans issued and ended, the inverse frames issued,
past the engine input and written, and the pack passes issued and ended,
each in the order of issue. The frame of each count follows from the order
of the unit page (forward frame ``j`` is ``(j mod K, j / K)``, inverse frame
``j`` is ``(j / 3, j mod 3)``). From these counts it asserts:

- The writer owns buffer ``(i, f)`` (``engine_owner``) exactly from the
  ``m_go`` of its forward frame to that frame's done pulse and from the last
  input beat of its inverse frame to that frame's done pulse, and never while
  a scan, an inverse read (issue to last input beat) or a pack pass of the
  buffer is in progress. An owner changes only in the cycle of a ``m_go``,
  after a last input beat of an inverse frame, after a done pulse or after
  ``start``.
- The forward frames are prepared in the order of the unit page, with the
  descriptor and buffer address of their frame, and each ``m_go`` follows a
  preparation that the wipe took. A scan is offered only for a written
  forward frame, in the order the frames were written. Inverse frames are
  offered only after all ``3K`` scans have ended, in the order ``(i, 0)``,
  ``(i, 1)``, ``(i, 2)``, with their descriptor. The pack pass of phase
  ``i`` is offered only after the three inverse frames of the phase were
  written, with their three buffer addresses. ``done`` comes only after
  every pack pass has ended.
- ``capture_ingress`` is set only after every forward frame has passed the
  engine input, stays set until the stage is idle, and is never set with a
  forward frame or a preparation outstanding.
- A preparation that waits stays offered and unchanged until the wipe takes
  it, unless the stage has stopped (the descriptor handover of the xt_seq
  page).
- After ``stop`` no ``m_go``, no command and no new preparation request is
  issued, and the stage is idle, with every owner clear and
  ``capture_ingress`` low, within 5 cycles of the done pulse of its last
  frame in flight.
- No preparation request, held preparation or ``m_go`` of a forward frame
  with ``f >= 1`` comes while ``cap_complete`` is low.

Induction at depth 6 needs the checker to state how the stage's own
registers follow the ports, and these are assertions of the same proof:
each counter of the stage equals the checker's count, the frames in flight
and the unwritten frames equal the differences of the counts, the counts
keep their order, the next inverse frame matches the inverse count, and the
stage's state agrees with the preparation held by the wipe, the start and a
stop. The cover run (``seq_excise_cover``) reaches the start command, a scan,
a scan at ``N`` = 8,192 and ``K`` = 2, an inverse frame with a buffer owned
by the writer, a pack pass, ``capture_ingress``, a forward frame 0 sent
before ``cap_complete``, ``done``, also at ``K`` = 2, and a stopped
stage that is idle with every owner clear, so the rules leave every pass
reachable. The rules are assertions in every simulation that binds the
checker, which the sequencer's unit tests and the top-level tests do.

Each assertion was shown to fail on a copy of the stage with a planted fault,
by a bounded run of 40 cycles that reports every failed assertion, or by the
proof (marked below) where the fault needs more cycles than that, because
``N`` = 8,192 or ``K`` = 2 spaces the frames further apart. The proof then
fails its induction step at the named assertion:

.. list-table::
   :header-rows: 1

   * - Fault
     - Assertions that failed
   * - Writer takes an inverse buffer at the command, not at the last input beat
     - ``a_owner_exact``, ``a_owner_not_read``, ``a_owner_rise``
   * - Writer keeps an inverse buffer after its done pulse
     - ``a_idle_clear``, ``a_owner_exact``, ``a_owner_not_read``,
       ``a_owner_written``, ``a_pack_owned``
   * - Owners cleared by ``stop``
     - ``a_owner_exact``, ``a_owner_fall``
   * - Owner of frame ``(i, f)`` at buffer ``4i + f``
     - ``a_idle_clear``, ``a_owner_exact``, ``a_owner_in_use``,
       ``a_owner_not_read``, ``a_owner_written``
   * - Scan after the ``m_go`` of its frame, not its done pulse
     - ``a_capture_ingress``, ``a_count_inverse``, ``a_count_job``,
       ``a_ingress_entered``, ``a_owner_exact``, ``a_owner_not_read``,
       ``a_read_owned``, ``a_scan_written``
   * - Inverse frames after the scans were issued, not ended
     - ``a_count_job``, ``a_inverse_scanned``, ``a_owner_not_read``
   * - Pack pass one inverse frame early
     - ``a_count_job``, ``a_done_drained``, ``a_done_packed``,
       ``a_idle_clear``, ``a_idle_drained``, ``a_owner_not_read``,
       ``a_pack_owned``, ``a_pack_written``
   * - Frame number taken from the phase bits
     - ``a_forward_order``, ``a_go_channel2``, ``a_owner_exact``,
       ``a_owner_not_read``, ``a_owner_written``, ``a_read_owned``
   * - ``m_go`` without a preparation
     - ``a_forward_order``, ``a_go_channel2``, ``a_go_prepared``,
       ``a_prep_channel2``, ``a_state_prep``
   * - One forward frame too many
     - ``a_count_flying``, ``a_count_inverse``, ``a_count_job``,
       ``a_forward_count``, ``a_forward_order``, ``a_idle_clear``,
       ``a_idle_drained``, ``a_ingress_entered``, ``a_owner_exact``,
       ``a_state_prep``
   * - Forward counter stepping by two
     - ``a_count_forward``, ``a_count_job``, ``a_forward_count``,
       ``a_forward_order``, ``a_ingress_entered``, ``a_owner_exact``
   * - Scan end also counted on the power done pulse
     - ``a_capture_ingress``, ``a_count_flying``, ``a_count_inverse``,
       ``a_count_job``, ``a_count_scan``, ``a_idle_clear``,
       ``a_idle_drained``, ``a_ingress_entered``, ``a_ingress_no_forward``,
       ``a_owner_exact``, ``a_owner_in_use``, ``a_owner_written``
   * - Pack end also counted on the inverse done pulse
     - ``a_command_withdrawn``, ``a_count_flying``, ``a_count_pack``,
       ``a_done_packed``, ``a_idle_clear``, ``a_idle_quiet``,
       ``a_owner_exact``, ``a_owner_in_use``, ``a_owner_written``,
       ``a_state_prep``, ``a_state_start``, ``a_stop_settles``
   * - Inverse phase stepping by two (proof)
     - ``a_count_next_inverse``
   * - Inverse buffer address of ``N`` < 8,192 at every ``N`` (proof)
     - ``a_inverse_order``
   * - Scan buffer address of ``N`` < 8,192 at every ``N`` (proof)
     - ``a_scan_order``
   * - ``capture_ingress`` at the last forward frame counted
     - ``a_capture_ingress``, ``a_ingress_entered``, ``a_ingress_no_forward``
   * - ``capture_ingress`` dropped in the stop states
     - ``a_ingress_held``
   * - ``capture_ingress`` kept while idle
     - ``a_capture_ingress``, ``a_idle_clear``, ``a_ingress_active``,
       ``a_ingress_entered``
   * - ``m_go`` in the cycle of ``stop``
     - ``a_owner_exact``, ``a_stop_no_go``
   * - Command not withdrawn at ``stop``
     - ``a_command_withdrawn``, ``a_count_flying``, ``a_idle_quiet``,
       ``a_pack_buffers``, ``a_start_first``, ``a_stop_no_command``,
       ``a_stop_settles``
   * - Preparation requested in the cycle of ``stop``
     - ``a_stop_no_prep``
   * - Waiting preparation withdrawn while the stage runs (proof)
     - ``a_prep_held``, ``a_state_prep``
   * - ``stop`` ignored in the start state
     - ``a_state_stopped``, ``a_stop_no_command``, ``a_stop_no_go``,
       ``a_stop_no_prep``, ``a_stop_settles``
   * - Drain that waits for a flush that has passed
     - ``a_stop_settles``
   * - Drain that leaves to an unknown state
     - ``a_state_known``, ``a_state_stopped``, ``a_stop_settles``
   * - Flush with a frame in the engine input
     - ``a_flush_between``
   * - Waiting command withdrawn without ``stop``
     - ``a_command_withdrawn``
   * - Frames 1 and 2 not held for ``cap_complete``
     - ``a_go_channel2``, ``a_prep_channel2``

``a_count_order`` relates the checker's own counts, which only the rules
drive, so no fault of the stage can break it. It fails at cycle 3 when the
rule ``r_done_order`` no longer requires a forward frame's last input beat
before its done pulse.

Tracker generations
~~~~~~~~~~~~~~~~~~~

Every input of ``xt_trk_ctx`` is free. The checker keeps the generation
that the rule gives for each link: zero at reset, one more at a handoff
that starts a pass and at a stop of a link that is not off, and otherwise
unchanged. It asserts that the store's generation is that value, that a
loop write is taken exactly when it carries the current generation of a
link that is neither off nor lost and is not overruled by a stop or a
handoff in the same cycle, that a taken write is stored as written, and
that a stale loop write, a stale rewrite of the pass context and a cycle
without writes leave the context as it was. A task proves one link, and
the eight tasks cover the store. The proof covers the store's rule, not
that the lanes put the generation of their start into every dump, which
the tracker's unit tests check.

What is not proved
------------------

- The RAM macros and ``xt_ram_sp`` themselves. The memory proof replaces
  them by free read data, so it shows that the crossbar routes and blocks
  correctly, not that a bank stores what was written.
- The full data and row widths of ``xt_mem``, and the memory's behaviour
  in the cycle in which ``rst_n`` falls between a request and its bank
  access (the checker is off while ``rst_n`` is low).
- Every capture size for the word-by-word layout of ``xt_ingress``. At the
  full size only the region bound is proved, and the proof that each word
  is written exactly once is bounded and made at ``N`` = 4, below the
  supported range, where the same shift and mask logic computes the
  address.
- The values of the jump engine's response (state and reduced phase).
  The unit tests compare them with the ``galois`` model.
- The frame walker, the activation arithmetic and the budget counter
  inside the sequencer job proofs, which take them as free and assume
  their answer times, and the bound of a whole activation, which is
  asserted in simulation only. That a frame reaches the memory only while its port owns the bank
  depends on the walker, the frame sources and the engine keeping the bank
  map's rules, which simulation checks.
- The verifier's side of a false alarm. The job proof takes the verifier
  as a partner that answers every grant, and its decision stage can hold a
  candidate after a job ends between the candidate and its grant
  (``doc/verification.rst``, "The hang").
- Jobs on more than two links, with more than three steps or bins, or at
  other sizes in the job proofs. The visit order depends only on the step
  count, the bin count and the link, which the proofs take at small values.
- The full 58 entries of ``xt_trk_fifo``, which only simulation checks.
- That the excision stage's neighbours answer. The excision proof takes
  done pulses, last input beats and the end of the stop as free, so it
  bounds the end of a stop only from the last done pulse, and asserts no
  bound on a whole activation. A cover at ``N`` = 8,192 reaches only the
  first scan within its depth.
- The fairness of the jump engine. The tracker has fixed priority, so a
  client of a higher index can wait for as long as lower clients keep
  asking.
