Code coverage
=============

Line and branch coverage of the RTL is measured in Verilator over the whole
test suite, with a target of 90 % for every unit. Only the files under
``rtl/`` count. Testbenches, checkers and the macro models in ``dv/macros``
are compiled with coverage too, but the report leaves them out.

Running
-------

Run the suite with coverage, then the report:

.. code-block:: sh

   python3 dv/run_tests.py --sim verilator --coverage
   python3 dv/coverage/report.py

With ``--coverage`` the runner builds every testbench into ``build/cov/``
with ``--coverage-line --coverage-user`` and the build configuration
``dv/coverage/coverage.vlt``, and each test writes
``build/runs/verilator/<test>/coverage.dat``. The runner deletes that file
before the test starts, so a test that dies leaves no stale data. The whole
run takes about 18 minutes on eight busy cores. Most of it is the C++ compile
of the two top-level testbenches, whose coverage set-up function is large.

``report.py`` takes the same ``--filter`` as the runner and merges the data
of the listed tests only. It writes the following into ``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``merged.dat``
     - Every test's data merged by ``verilator_coverage --write``
   * - ``rtl.dat``, ``rtl.info``
     - The RTL points alone, as coverage data and as lcov data
   * - ``annotated/``
     - Annotated RTL sources from ``verilator_coverage --annotate``. A line
       whose count starts with ``%`` was never executed.
   * - ``summary.txt``
     - Per-unit, per-file and total coverage, exclusions and cover points
   * - ``uncovered.txt``
     - Every uncovered point as ``file:line kind``

The report exits with 0 when it could report. With ``--strict`` it also
fails when a unit is below target.

What the numbers count
----------------------

Verilator 5.052 with ``--coverage-line`` places two kinds of points.

.. list-table::
   :header-rows: 1

   * - Kind
     - Points
   * - line
     - The body of each ``always`` block, task and function (``block``),
       each case item (``case``), and the arms of the ``else if`` parts of
       an ``if`` chain (``elsif``, ``if``, ``else``)
   * - branch
     - Both arms of every procedural ``if`` that is not an ``else if``,
       with an implied empty ``else`` counted as an arm (``if``,
       ``else``), and both arms of every ``?:`` inside a procedural block
       (``cond_then``, ``cond_else``)

The arms of one decision can therefore fall under both kinds, and the two
numbers together count every arm of every procedural ``if``, ``case`` and
``?:``. A continuous assignment has no point, so a ``?:`` in an ``assign``
is not counted. Branch coverage here is arm coverage of procedural
decisions, not condition or expression coverage. The
report folds every instance and parameter set of a module into one point
per source location, and a point is covered when any instance in any test
reached it. ``verilator_coverage --report summary build/coverage/rtl.dat``
counts per instance instead and gives slightly different totals.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its file
and line, the point kind (or ``*``) and a reason. A line number of ``*``
leaves a whole file out of the coverage build, which ``coverage.vlt`` does
with ``coverage_off``, and the report stops if the two files disagree.

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``xt_fft_twiddle_rom.v``, ``xt_wipe_sine.v``
     - Generated constant tables. Their values are checked against the
       models by the transform and wipe tests, and their 2,048 and 256
       case items would swamp the unit counts and the compile time.
   * - ``xt_seq_budget.v:18`` else
     - Hold of the activation cycle counter at 2^32 - 1, which takes
       2^32 cycles to reach.
   * - ``xt_seq.v:627`` default
     - Default arm of the sequencer state case. Encodings 12 to 15 are
       never loaded.

Results
-------

Measured with ``make coverage`` over 234 test runs (every test of the
suite, all passing but the listed known failure ``trk_ranging_k1``, whose
data is merged too): 989 of 998 line points (99.1 %) and 1,598 of 1,609
branch points (99.3 %). Every unit is above 97 %. One file is below 90 % on
its own, ``rtl/trk/xt_trk_strobe.v`` at 20 of 23 lines (87.0 %) and 24 of 26
branches. The table below is the earlier run over 149 tests, before the
tracker and the polyphase, queue and tracking tests were added:

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - codegen
     - 29/29 (100.0 %)
     - 72/72 (100.0 %)
   * - common
     - 2/2 (100.0 %)
     - 6/6 (100.0 %)
   * - csr
     - 67/67 (100.0 %)
     - 70/70 (100.0 %)
   * - fft
     - 57/57 (100.0 %)
     - 106/106 (100.0 %)
   * - fold
     - 11/11 (100.0 %)
     - 41/42 (97.6 %)
   * - ingress
     - 37/37 (100.0 %)
     - 60/60 (100.0 %)
   * - mem
     - 27/27 (100.0 %)
     - 8/8 (100.0 %)
   * - peak
     - 22/22 (100.0 %)
     - 89/90 (98.9 %)
   * - seq
     - 138/140 (98.6 %)
     - 233/245 (95.1 %)
   * - verify
     - 147/149 (98.7 %)
     - 228/230 (99.1 %)
   * - wipe
     - 50/50 (100.0 %)
     - 96/96 (100.0 %)
   * - xmul
     - 54/54 (100.0 %)
     - 82/82 (100.0 %)
   * - total
     - 641/645 (99.4 %)
     - 1,091/1,107 (98.6 %)

Every unit meets the target. Two files of the sequencer are below it on
their own: ``xt_seq.v`` at 88.9 % branch and ``xt_seq_setup.v`` at 83.3 %
branch.

Uncovered points
----------------

.. list-table::
   :header-rows: 1

   * - Point
     - Meaning and the test that would reach it
   * - ``xt_seq.v:500``, ``:514``
     - Abort or memory error while the sequencer is in ``S_PREP`` or
       ``S_PREP_WAIT``. The sequencer testbench aborts at fixed times that
       fall in other states. A test needs an abort a few cycles after the
       capture ends.
   * - ``xt_seq.v:550``, ``:558``
     - An abort or error that overrides the outcome in ``S_STOP`` or
       ``S_DRAIN``. Same test, with the abort timed to a stop.
   * - ``xt_seq.v:592``
     - The budget is spent when a verification fails, so the job parks
       from ``S_VERIFY``. A budget test with a false alarm in its last
       affordable cell reaches it.
   * - ``xt_seq.v:506``
     - ``S_PREP`` entered with the cursor not yet set, both arms of the
       ``setup_ready`` wait. No test enters ``S_PREP`` that way.
   * - ``xt_seq.v:605`` else
     - ``S_END`` waiting for a busy cursor. The cursor is always idle when
       a job ends in the current tests.
   * - ``xt_seq_setup.v:171``, ``:183``, ``:188``, ``:189``
     - A negative elapsed time (capture before the job's reference time)
       and the window start wrapping below zero. A job whose reference time
       lies after the capture reaches them.
   * - ``xt_seq_cell.v:101`` cond_else
     - A cell base that crosses the end of the code. A search window that
       wraps past ``L`` reaches it.
   * - ``xt_verify_ctrl.v:440``
     - Refinement to the lower neighbour bin. The verifier case generator
       always offsets the carrier by one bin upwards, so a downward offset
       is needed.
   * - ``xt_verify_decide.v:200``, ``:201``
     - Comparison of a group key with a zero mantissa. A cell where a
       candidate position has zero power reaches it.
   * - ``xt_verify_corr.v:235`` cond_then
     - Saturation of the sub-block magnitude sum. It needs a sum past the
       accumulator width, which full-scale samples over the longest
       segment may reach.
   * - ``xt_peak.v:234``
     - Flush of the peak search. No test flushes it, neither the unit
       testbench (``flush`` is tied low) nor an abort during a search at
       the top.
   * - ``xt_fold.v:199``
     - Flush in the same cycle as the segment start request is accepted.
       The fold testbench flushes at one fixed offset, so the flush needs
       a random delay.

The test ``fold_flush_request_pending`` (two segments with memory
interference, flush after the first frame) was added to reach the other
flush arm of the fold, ``xt_fold.v:144``, a request accepted after a flush.

Cover points
------------

The runner's ``--coverage-user`` records the checkers' ``cover property``
statements and the covergroup bins of the top-level testbench. The report
lists every one with its hit count, and all are hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``xt_csr_sva`` ``c_record_sent``
     - 372
   * - ``xt_csr_sva`` ``c_write_read_same_cycle``
     - 1,302 (unit testbench only)
   * - ``xt_fft_sva`` back-to-back output frames
     - 240
   * - ``cg_access.cp_region`` (global, code, job, result, unmapped)
     - 1,432, 993, 2,257, 2,941, 357
   * - ``cg_access.cp_kind``, ``cp_strobe``, ``cp_resp``
     - every bin hit (at least 357)
   * - ``cg_access.x_region_kind`` (10 bins)
     - every bin hit (at least 178)

The acquisition scenarios of the test plan (Nth, F, N, peak positions,
fold across the code end, data transitions, window ends, false alarm and
noise only) are covered by the choice of tests rather than by cover points.
