Formal proofs
=============

A few properties are hard to reach in simulation because they depend on a
rare alignment of requests, owners, resets or counters. They are proved with
SymbiYosys on the RTL, at the full size where the proof closes and at a
reduced size where it does not. Each property is written once, as a
concurrent assertion of one clocked expression in a checker under
``dv/sva/xt_*_formal_sva.sv``. The same checker is read by the proof and
can be bound into a simulation, so a property that the proof relies on is
also checked in every test that adds the checker to its file list.

Running the proofs
------------------

Run every proof from the repository root with::

    python3 dv/formal/run.py

and a subset with ``--filter REGEX``. The runner calls ``sby`` in each
folder under ``dv/formal``, writes its work to ``build/formal/<proof>``,
prints the engine and the kind of each proof as it starts, then its
result and run time, and ends with ``N passed, N failed``. A proof that
fails, errors or exceeds ``--timeout`` (900 s by default) counts as
failed. An undecided proof is a failure, never a pass.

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
free input in the proof and with an LFSR in simulation.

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

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Result
     - Run time
   * - ``mem_access``
     - ``xt_mem``, 16 channels, 28 banks, free bank read data, 4 data bits
       and 2 row bits per request, one task per bank
     - smtbmc yices
     - unbounded, k-induction depth 5
     - 390 s (6 tasks at once)
   * - ``mem_read``
     - As ``mem_access``, one task per channel and one for ``err_pulse``
     - smtbmc yices
     - unbounded, k-induction depth 5
     - 490 s (6 tasks at once)
   * - ``rec_fifo``
     - ``xt_csr_rec_fifo``, 8 records of 4 beats, 2-bit beats
     - abc pdr
     - unbounded
     - 85 to 350 s
   * - ``jump``
     - ``xt_codegen_jump``, full size
     - abc pdr
     - unbounded
     - 300 to 480 s
   * - ``ingress``
     - ``xt_ingress``, full size, ``log2 N`` 10 to 13
     - abc pdr
     - unbounded
     - 10 to 100 s
   * - ``ingress_small``
     - ``xt_ingress`` with ``N`` = 4 (``log2 N`` = 2), ``K`` of 1, 2 or 4
     - smtbmc yices
     - bounded, depth 40
     - 80 s
   * - ``trk_fifo``
     - ``xt_trk_fifo`` with 4 entries (``DEPTH`` 4; 58 in the design)
     - abc pdr
     - unbounded (pdr)
     - 38 s

A task of a proof checks the assertions of one bank or one channel (the
macros ``XT_MEM_FORMAL_GROUP``, ``XT_MEM_FORMAL_BANK`` and
``XT_MEM_FORMAL_CHANNEL`` select them, and without them the checker holds
every assertion), and
the runner counts the proof as passed only when every task passed. The
memory proofs are split this way because one solver call over all 101
assertions did not finish in 10 minutes, while one bank takes under a
minute. Run times were measured on a shared machine with other jobs running, and
vary by a factor of a few from run to run. The proofs at a reduced width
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
``cap_drop`` that also pulses with ``cap_done`` (``a_end_once``) and, for
the sample FIFO, a restart mark that a marker clears
(``a_tracked_first``), a marker flag copied from the last mark
(``a_tracked_marker``), a marker that keeps the beat's data
(``a_tracked_data``), a head that advances without ``m_ready``
(``a_head_hold``), a FIFO that reports full one entry early
(``a_drop_full``) and a ``m_valid`` raised by an input beat
(``a_valid_count``). Note that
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
never together, and that no capture starts while one is open. At the reduced
size it also follows one arbitrary word address and asserts that a capture
writes it at most once, and exactly once by ``cap_done`` when it lies inside
the region.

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
- The sequencer's ownership rules. A bank has one owner by construction,
  because each bank has a single owner field, but that a frame never
  reads a bank its port does not own depends on the sequencer, the frame
  sources and the engine together, and no proof covers it yet.
- The full 58 entries of ``xt_trk_fifo``, which only simulation checks.
- The fairness of the jump engine. The tracker has fixed priority, so a
  client of a higher index can wait for as long as lower clients keep
  asking.
