Coverage
========

Coverage is measured in the Verilator pass of ``make test``. Every
testbench is built with line, branch and user coverage, and every test
writes its own coverage file. ``make coverage`` then merges these files and
checks three things: line and branch coverage of the RTL, the test plan's
cover points, and that every listed test left its data. It runs no
simulation of its own.

Running
-------

Run the suite, then the report:

.. code-block:: sh

   make test
   make coverage

``make coverage`` needs the data of ``make test`` with the same ``FILTER``
and ``SUITE``, so run ``make test FILTER=REGEX`` before ``make coverage
FILTER=REGEX``. Without the data it fails and tells you to run ``make
test`` first. ``make ci`` runs the two in that order over the CI suite,
which leaves out the tests of ``dv/tests/regress_only.txt``, and ``make
regress`` over every test (``SUITE=full``), so nothing is simulated twice.
The same steps without ``make`` are:

.. code-block:: sh

   python3 dv/run_tests.py --sim verilator --suite ci --coverage
   python3 dv/coverage/report.py --strict --suite ci

The runner builds every testbench into ``build/cov/`` with
``--coverage-line --coverage-user`` and the build configuration
``dv/coverage/coverage.vlt``, and each test writes
``build/runs/verilator/<test>/coverage.dat`` next to its ``sim.log``. Set
``XT_BUILD`` to use another folder than ``build``. Before every Verilator
run the runner deletes the test's coverage file and log, so a test that
does not start, crashes or runs without coverage leaves no data behind.

The coverage build keeps its cold set-up code at ``-O0`` and compiles the
run-time code at ``-O1``. The set-up function of a top-level testbench
registers every coverage point with one call, about 13,000 calls in one
function. On a loaded machine that one file took the compiler 12 minutes
at ``-O1`` and 9 seconds at ``-O0``.

With ``--strict``, which ``make coverage`` uses, the report fails when:

* a listed test has no coverage file;
* line or branch coverage of all of ``rtl/`` is below 90 %;
* a unit (a folder under ``rtl/``) is below 90 % of lines or branches;
* a test plan cover point or event is not hit, or is missing from the data;
* any other cover property or covergroup bin is not hit;
* an exclusion has gone stale (see below).

A file below 90 % on its own is listed but does not fail the report.

The report writes the following into ``build/coverage/``:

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
decisions, not condition or expression coverage. The report folds every
instance and parameter set of a module into one point per source location,
and a point is covered when any instance in any test reached it.
``verilator_coverage --report summary build/coverage/rtl.dat`` counts per
instance instead and gives slightly different totals. Only files under
``rtl/`` count. Testbenches, checkers and the macro models are built with
coverage too, and the report leaves their line and branch points out.

Cover points
------------

The test plan's cover points are ``cover property`` statements in two
cover modules. ``dv/sva/xt_top_cover.sv`` binds itself to ``xt_top`` and is
listed in ``dv/sva/top_checkers.f``, so every top-level testbench carries
it. It reads top-level nets and a few internal signals of the sequencer
(``state_reg``, ``save``) and the verifier (``cand_valid``,
``group_valid``, ``group_d``). ``dv/sva/xt_trk_cover.sv`` binds itself to
``xt_trk`` and is listed in ``dv/sva/trk_checkers.f``, so the tracker unit
testbench and the top-level testbenches both carry it, and a tracker point
counts whether a unit or a top-level test hits it.

Verilator records each labelled property in the coverage file.
``get_coverage()`` returns 0 in Verilator, so the report reads the counts
from the merged data and takes the list of expected points from the labels
in the two sources. A point is named by its file and label, its counts are
summed over every instance and test, and a label used in both files stops
the report. A point that no build carries fails as missing. The summary
names up to four tests whose own data hits each point.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``c_n_1024`` to ``c_n_8192``
     - A job is activated (``cap_arm`` rises) with that ``N``
   * - ``c_f_1``, ``c_f_between``, ``c_f_32``
     - A job is activated with ``F`` of 1, of 2 to 31, or of 32
   * - ``c_k_1``, ``c_k_2``, ``c_k_4``
     - A job is activated with that ``K``
   * - ``c_nth_1`` to ``c_nth_4``
     - A job is activated with that ``Nth``
   * - ``c_degree_5``, ``c_degree_25``
     - A job is activated with a code of that degree
   * - ``c_fold_code_end``
     - The fold takes a replica whose segments run past the code end
       (code base plus ``F*N`` above ``L``)
   * - ``c_relpos_zero``
     - The verifier reports a verified group at relative position
       ``d = 0``
   * - ``c_slot_end_mid_search``
     - The slot of the job's link ends while the sequencer searches its
       capture (preparation to verification)
   * - ``c_abort_queued``, ``_armed``, ``_capture``, ``_search``,
       ``_verify``
     - ``job_abort`` for a queued job, or for the job in that stage
       (searching is preparation, search, stop and drain)
   * - ``c_budget_split``
     - A job parks with its cursor saved because the budget is spent
   * - ``c_reason_1`` to ``c_reason_15``
     - A job is rejected with that reason, at submission or when picked
   * - ``c_strobe_overlap``, ``c_fifo_drop``
     - The tracker's overlap or drop pulse
   * - ``c_trk_0_to_1``, ``1_to_2``, ``1_to_4``, ``2_to_3``, ``3_to_2``,
       ``2_to_4``, ``3_to_4``
     - A link of the tracker changes between the two states named
   * - ``c_trk_stop_to_0``
     - A link leaves a non-zero state for state 0 within two cycles of a
       stop of that link

There is no point for a change from state 1 to state 3, because the last
dump of a handoff pass moves the link to state 2 or 4 and never to state 3
(xt_trk specification, section Lock detectors).

Some points are known only to the stimulus. The acquisition testbench
(``dv/acq``) takes them from ``gen.py``, which adds a ``cover_<name> 1``
line to the expected results of the job, and prints ``COVER <name>`` after
the job's result has been checked. The report counts these lines in the
logs of passing Verilator runs only.

.. list-table::
   :header-rows: 1

   * - Event
     - Printed when
   * - ``k_one``
     - A detected signal was injected at ``k = 1``, a whole number of
       chips one chip before a step base plus a multiple of ``N``
   * - ``k_n``
     - The same at ``k = N``
   * - ``data_transition_in_block``
     - The injected signal changes its data sign inside a channel of
       ``2*N*K`` samples, not at its edge

Note that ``k = N`` puts the peaks at relative position 0, so the test that
prints ``k_n`` also hits ``c_relpos_zero``. The two are kept apart because
one is read from the stimulus and the other from the verifier.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its file
and line, the point kind (or ``*``) and a reason. A line number of ``*``
leaves a whole file out of the coverage build, which ``coverage.vlt`` does
with ``coverage_off``, and the report stops if the two files disagree. An
excluded point must be unreachable, so the report fails on an exclusion
that matches no point or matches a point that some test reached. That
catches a line number left behind by an edit of the file.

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
   * - ``xt_seq_control.v:530`` default
     - Default arm of the sequencer state case. Its 13 named states use
       encodings 0 to 12, and encodings 13 to 15 are never loaded.
   * - ``xt_seq_excise.v:185`` default
     - Default arm of the excision stage's state case. Encodings 5 to 7
       are never loaded.
   * - ``xt_trk_strobe.v:137`` default
     - Default arm of the record phase case. Code 7 is never loaded.
   * - ``xt_excise_window_rom.v:522`` default
     - Default arm of the generated window table, which has an item for
       every one of the 512 index values.

Results
-------

The figures below are from the coverage stage of one ``.ci/run`` of this
version on eight cores from a clean clone, over the Verilator data of the
464 test runs of the CI suite, which hit every cover point of the test
plan. ``make coverage SUITE=full`` was not run on this version.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - codegen
     - 29/29 (100.0 %)
     - 72/72 (100.0 %)
   * - common
     - 7/7 (100.0 %)
     - 8/8 (100.0 %)
   * - csr
     - 96/96 (100.0 %)
     - 92/92 (100.0 %)
   * - excise
     - 608/608 (100.0 %)
     - 180/180 (100.0 %)
   * - fft
     - 57/57 (100.0 %)
     - 106/106 (100.0 %)
   * - fold
     - 12/12 (100.0 %)
     - 41/42 (97.6 %)
   * - include
     - 4/4 (100.0 %)
     - 0/0
   * - ingress
     - 40/40 (100.0 %)
     - 68/68 (100.0 %)
   * - mem
     - 27/27 (100.0 %)
     - 8/8 (100.0 %)
   * - peak
     - 22/22 (100.0 %)
     - 90/90 (100.0 %)
   * - seq
     - 184/187 (98.4 %)
     - 350/353 (99.2 %)
   * - trk
     - 408/409 (99.8 %)
     - 629/630 (99.8 %)
   * - verify
     - 151/152 (99.3 %)
     - 231/232 (99.6 %)
   * - wipe
     - 58/58 (100.0 %)
     - 102/102 (100.0 %)
   * - xmul
     - 50/50 (100.0 %)
     - 86/86 (100.0 %)
   * - total
     - 1,753/1,758 (99.7 %)
     - 2,063/2,069 (99.7 %)

No file is below 90 % on its own.

Uncovered points
----------------

The points below are every point that the ``make ci`` run of this version
left uncovered (``build/coverage/uncovered.txt``).

.. list-table::
   :header-rows: 1

   * - Point
     - Meaning and the test that would reach it
   * - ``xt_seq_control.v:383``, ``:389``, ``:397``
     - Abort or memory error while the sequencer is in ``S_PREP`` or
       ``S_PREP_WAIT``, and ``S_PREP`` entered before the cursor is set.
       The aborts of ``queue_abort_stages`` fall in other states, so a
       test needs an abort a few cycles after the capture ends.
   * - ``xt_seq_control.v:368``
     - Abort or memory error in ``S_EXCISE`` in the cycle in which the
       excision stage reports that it is done.
   * - ``xt_seq_excise.v:164``
     - Stop of the excision stage before its start command is taken, in
       the cycle or two after ``cap_half``.
   * - ``xt_fold.v:207``
     - Flush in the same cycle as a segment start request is accepted.
   * - ``xt_trk_loop.v:439`` cond_else
     - A pass dump left out. The pass runs ``2(P+1)NK`` samples on periods
       of ``NK/4``, so every one of its ``8(P+1)`` dumps is full.
   * - ``xt_trk_prop.v:131``
     - Default arm of a phase state case whose unused encodings are never
       loaded. It is a candidate for an exclusion.
   * - ``xt_verify_corr.v:235`` cond_then
     - Saturation of the sub-block magnitude sum, which needs a sum past the
       accumulator width.
   * - ``xt_verify_decide.v:207``
     - Comparison of a group key with a zero mantissa. A cell where a
       candidate position has zero power reaches it.

Cover point results
-------------------

The coverage stage of this version's run hit every test plan cover point.
The hits below are from an earlier run of 255 tests, in which the tracker
points were still read at ``xt_top`` and no test used ``F`` of 1 or 32.
That run hit every other test plan point.

.. list-table::
   :header-rows: 1

   * - Point
     - Hits
   * - ``c_n_1024``, ``c_n_2048``, ``c_n_4096``, ``c_n_8192``
     - 222, 24, 71, 10
   * - ``c_f_between``
     - 327
   * - ``c_k_1``, ``c_k_2``, ``c_k_4``
     - 240, 43, 44
   * - ``c_nth_1`` to ``c_nth_4``
     - 16, 258, 15, 38
   * - ``c_degree_5``, ``c_degree_25``
     - 1, 4
   * - ``c_fold_code_end``, ``c_relpos_zero``
     - 23, 9
   * - ``c_slot_end_mid_search``
     - 290
   * - ``c_abort_queued``, ``_armed``, ``_capture``, ``_search``,
       ``_verify``
     - 1, 65, 1, 2, 1
   * - ``c_budget_split``
     - 23
   * - ``c_reason_1`` to ``c_reason_13``
     - 5 each, 6 for reason 9
   * - ``c_reason_14``, ``c_reason_15``
     - 2, 12
   * - ``c_strobe_overlap``
     - 1
   * - ``c_trk_0_to_1``, ``1_to_2``
     - 109, 109
   * - ``c_trk_2_to_3``, ``3_to_2``, ``2_to_4``, ``3_to_4``
     - 103, 11, 2, 1
   * - ``c_trk_stop_to_0``
     - 23
   * - ``k_one``, ``k_n``, ``data_transition_in_block``
     - 4, 4, 2

The points that run missed are hit by the tests below, each run on its own
with coverage. The tracker unit tests now add their hits to every tracker
point, so the tracker counts of a full run will be higher than above.

.. list-table::
   :header-rows: 1

   * - Point
     - Test
     - Hits
   * - ``c_f_1``
     - ``top_acq_f1`` (``N`` = 1,024, ``Nth`` = 1, step ``N``)
     - 1
   * - ``c_f_32``
     - ``top_acq_f32`` (``N`` = 1,024, ``Nth`` = 2, step ``30*N``)
     - 1
   * - ``c_fifo_drop``
     - ``trk_fifo_overflow``
     - 6,160
   * - ``c_trk_1_to_4``
     - ``trk_handoff_noise``, a handoff pass over a capture of noise alone
       that must end in state 4 with interrupt 4
     - 1

Note that the pass correlates 4-bit samples, so its C/N0 estimate of noise
reads between about -20 and -90, mostly above the reset pull-in threshold
``TRK_CN0_THR[31:16]`` of -88 that the pass uses.
At the reset settings a pass over noise can therefore keep code lock and
end in state 2. ``trk_handoff_noise`` sets both thresholds to 0 for its
link.

The other cover properties of the checkers and the register access
covergroup of ``dv/tb`` are all hit.
