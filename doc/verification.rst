Verification
============

xt is verified at the top level against two models written from the
specification. The bit-exact model in ``dv/model`` reproduces every number
that the block reports for an acquisition, and the floating-point model
gives the reference performance of the method. A class-based SystemVerilog
testbench in ``dv/tb`` drives ``xt_top`` through its ports only, checks
every response against a register model or against the bit-exact model,
and collects functional coverage. Unit testbenches under ``dv/unit`` cover
each unit alone and are described in the unit pages. The FFT engine and
the peak search also run their unit tests at the reduced sizes of their
layouts (``dv/unit/fft_small``, ``dv/unit/peak_small``), and the tracker at
one link (``dv/unit/trk_small``).

Models
------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/xt_code.py``
     - Code configuration, Fibonacci recurrence with the wrap at ``L``,
       register state at a phase (jump), folded replica. The recurrence is
       computed in blocks with the squared recurrence
       ``a(n) = XOR g_t a(n - t*2^k)``, so a period of ``2^25 - 1`` chips
       takes well under a second. ``galois_sequence`` gives the reference
       sequence from the ``galois`` package.
   * - ``dv/model/xt_ingress.py``
     - Requantization and saturation, slot starts, the capture starts of
       an armed link, saturation count, capture layout at every fold factor ``P`` (pack and unpack, capture
       time of a position, the samples of ``cap_half`` and ``cap_done``),
       channel and phase blocks, and the ``K*P`` windows of a channel.
   * - ``dv/model/xt_signal.py``
     - Signal generator: code with a fractional chip delay, ``K`` samples
       per chip with integrate-and-dump sampling, carrier offset and phase,
       data sign changes at given sample times, complex noise at a given
       per-sample SNR, 8-bit I and Q with clipping, slot patterns of
       several links, and the stimulus file writer.
   * - ``dv/model/xt_model.py``
     - Bit-exact model: wipe (NCO, table, rotator, rounding), engine
       (staged radix-2 transform, twiddle table, frame shift, exponent,
       largest component), product (alignment, fusion, shift rule),
       peak search (ranking, block exclusion, threshold), verifier
       (agreement within ``K`` positions, groups with their defining peak,
       segment ranges shifted across the position wrap, group order,
       shift-and-add sub-block magnitude, refinement, fraction), sequencer
       (checks, coverage, window move, step bases, bin order, X frame order,
       spectrum and replica slot map, replica kept or not, cycles per bin)
       and ``Acquisition``, which searches a capture cell by cell. A job's
       ``log2p`` sets the fold factor: the X frames of the ``P`` windows of
       each channel, the fusion of ``K*P`` terms, ``Ns`` with a channel's
       two peaks counted once unless adjacent, and correlators over the
       whole capture of ``2*(P+1)`` sub-blocks.
   * - ``dv/model/xt_float.py``
     - Floating-point model of the method: two channels of ``2N`` samples,
       ``F`` folded segments zero-padded to ``2N``, circular correlation by
       FFT with the polyphase sum (the ``K*P`` terms of a folded job), two
       largest peaks per channel, agreement directly or at offset ``N``
       (across channels only when ``P`` is above 1), the time-domain
       post-process over the candidate segments, and excision of ``2P + 1``
       frames per phase.
   * - ``dv/model/fold_check.py``
     - Input folding check of both models at ``P`` of 2 and 4: capture
       layout at every legal ``N``, ``K`` and ``P``, rejection reasons 7 and
       17 to 20, replica slots and cycles per bin, and a noise-free signal
       at the first and the last chip of a step's window detected at the
       right phase and bin with a fused peak ``P`` times that of one
       window.
   * - ``dv/model/loss_study.py``
     - Implementation loss study, parameter sweep and code length study
       (see below).
   * - ``dv/model/fold_study.py``
     - Input folding studies: loss and gain at each fold factor, Doppler
       step and rate, code Doppler, false alarms and data transitions
       (see below).

The replica frame is the integer folded sum ``r(n)`` (between ``-F`` and
``F``) as the real part, zero imaginary part and upper half, with exponent
0, as the xt_fold page specifies. ``Acquisition.replica`` holds that scale.
The model visits the cells in the sequencer's order and does not simulate
cycles (it gives only the cycles per bin of the search-rate formula), so the
scheduling of the H and X frames does not change its results.

Testbench
---------

The testbench is ``dv/tb/tb_xt_top.sv`` with the classes of
``dv/tb/xt_tb_pkg.sv`` and the interface ``dv/tb/xt_tb_if.sv``.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``xt_axil_driver``
     - AXI4-Lite master. Address and data channels start in random order
       with random delays, ``bready`` and ``rready`` are held back for a
       random time, and it checks that ``bvalid``, ``rvalid`` and their
       payload stay stable until accepted. It returns the handshake cycle
       used for ordering checks.
   * - ``xt_reg_model``
     - Every register with its reset value, field mask and access type (RO,
       RW, W1C, RC, WO). A write with a strobe other than ``4'hF`` changes
       nothing, and an address outside the map answers SLVERR.
   * - ``xt_sample_driver``
     - Sample stream from a stimulus file or random slots of random links,
       with random gaps in ``tvalid``.
   * - ``xt_sample_monitor``
     - Counts accepted beats (the sample counter), decodes slot starts,
       applies the shift in force at each slot start and counts saturated
       in-slot samples. It checks ``tready`` in every cycle.
   * - ``xt_record_monitor``
     - Applies random ``tready`` on ``m_axis_meas``, checks that a beat is
       held until accepted, that a record has exactly four beats with
       ``tlast`` on the fourth and no gap, and that the payload is zero
       when not valid.
   * - ``xt_scoreboard``
     - Counts checks and failures. A test prints ``TEST PASSED`` only when
       at least one check ran and none failed.
   * - ``xt_coverage``
     - Register access coverage: region (global, code, job, result,
       unmapped) crossed with read and write, strobe and response.
   * - ``xt_env``
     - Holds the above and offers ``write``, ``read`` and ``read_check``.

The test is chosen with ``+test=NAME``. Every test has a cycle watchdog
(``+max_cycles``, 200,000 by default), prints its progress and fixes its
seed in ``dv/tb/tests.txt``. Acquisition tests take their stimulus from
``dv/tb/gen.py``, which the runner calls with the test's plusargs. It writes
``stream.hex`` (one beat per line), ``job.txt`` (register writes) and
``expected.txt`` (the bit-exact model's outcome) into the test's case
folder (``build/runs/cases/<test>``). The runner calls a test's generator
once per call, and both simulators read the same files.

Running the tests
-----------------

``make test`` calls ``dv/run_tests.py``, which runs the tests of the
``tests.txt`` files in Verilator and in the team simulator on ``JOBS``
cores. Verilator builds each testbench once, with coverage, and every test
of that testbench runs the same binary. The runs start longest first, by
the processor seconds of the last run (``build/runs/times.json``), else by
``dv/tests/run_times.tsv``, else by the test's ``+max_cycles`` at 20,000
cycles per second, scaled to the known times of the other tests of its
testbench. The table is generated by ``dv/tests/run_times.py`` from the
``times.json`` of test runs, so a clean clone starts in a good order. It
holds only the runs and builds measured so far, and you refresh it by
running the generator after a full ``make test``. The
testbench builds start first, with the build whose time plus its longest
test is longest at their head. Each result line gives the wall and the
processor seconds of the run, and the processor seconds are what an idle
core would take.

The ``SUITE`` variable sets the scope of ``make test``, ``make coverage``
and ``make formal``. ``make ci`` runs them with ``SUITE=ci``, the default,
and ``make regress`` with ``SUITE=full``. The CI suite leaves out the tests
of ``dv/tests/regress_only.txt`` and runs in the team simulator only the
tests of ``dv/tests/both_simulators_ci.txt``, which are every unit test and
a few short top-level tests of registers, resets, interrupts, a rejected
job, a handoff and the worked case. Every other test of the CI suite runs in Verilator alone. The full
suite runs every test in both simulators. Each line of the two lists gives
a regular expression, which matches the whole test name or the whole path
of the test (``dv/unit/trk/trk_stop``), and its reason, and the runner
stops on a pattern that matches no test. A new test runs in CI, in
Verilator, unless a line names it. ``dv/run_tests.py`` takes ``--suite ci``
or ``--suite full`` (the default when you call it yourself).

The tests of ``regress_only.txt`` are tracking runs of one to seven
minutes, and a shorter test of the same mode and testbench stays in CI.
The CI suite reaches the same line and branch coverage and hits every
cover point of the test plan (``doc/coverage.rst``), and its tests still
measure the search-rate and ranging targets of the requirements. The
figures of the tracking tests below are measured by ``make regress`` only:

.. list-table::
   :header-rows: 1

   * - Regress only
     - Test of the same mode in CI
   * - ``trk_eight_links_m10db``, ``trk_eight_links_hold100_m10db``,
       ``trk_two_links_m10db``, ``trk_uneven_slots_m10db``,
       ``trk_eight_links_pullin_*``, ``trk_pullin_period_256``,
       ``_512``, ``_2048``, ``_4096``
     - ``trk_pullin_period_1024`` (two links, reset settings)
   * - ``trk_eight_links_96lsb``, ``trk_two_links_96lsb``,
       ``trk_false_lock_one_spacing``, ``trk_false_lock_*_m10db``,
       ``trk_freq_step_three_spacings``, ``trk_handoff_alias_n1024_m10db``
     - ``trk_false_lock_two_spacings``
   * - ``trk_eight_links_no_tlast_m10db``
     - ``trk_untagged_link_change_m10db``, ``trk_untagged_block_close``
   * - ``trk_pullin_steps_n4096``, ``trk_pullin_steps_n8192``,
       ``trk_pullin_limit``
     - ``trk_pullin_steps_n1024``, and ``trk_long_slot`` (unit)
   * - ``trk_slots_without_pair_m10db``
     - ``trk_slots_without_pair`` (unit)
   * - ``trk_slotted_loss_fallback``
     - ``trk_lock_loss_fallback``, ``trk_vanish_pullin_512``
   * - ``trk_ranging_k1``, ``trk_ranging_k1_80lsb``, ``trk_ranging_k2``,
       ``trk_ranging_k4`` (below the specified 96 LSB)
     - ``trk_ranging_worst_k1``, ``trk_ranging_worst_k2``,
       ``trk_ranging_worst_k4``

``make ci`` and ``make regress`` run their stages side by side through
``dv/ci.py``. Lint, elab, the tests, the proofs and the mutants start at
once, and coverage starts when the tests end. The stages share ``JOBS``
processor slots, and no stage runs more jobs than there are slots. Every
request for slots gives the processor seconds of the work it starts: a
test, a testbench build together with its longest test, a proof task, an
equivalence proof, or a build or test of a mutant row together with the
whole row. The driver serves the longest first, whatever its stage, so on
two cores as on eight a long build, proof or mutant row never starts at
the end behind the short tests. A build and a proof task take one slot
each, because neither keeps two cores busy. The tests' requests count 60 s
more, so that the coverage report, which can only start after the last
test, is not left waiting behind the other stages. Lint, elab and coverage
hold their slot from their start. Every output line starts with its stage
name, each stage's log is kept in ``build/ci/<stage>.log``
(``build/regress/`` for ``make regress``), and the run ends with a table
of every stage's result, times and processor seconds. A stage that fails
fails the run.

Tests
-----

Register, stream and job tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Status
   * - ``top_reg_reset``
     - Every register reads its reset value, twice, with and without
       random delays.
     - passes
   * - ``top_reg_access``
     - 1,500 random reads and writes, including partial strobes and
       unmapped addresses, against the register model. Writes to RO and
       WO registers change nothing and answer OKAY.
     - passes
   * - ``top_reg_slverr``
     - Reads and writes of unmapped word addresses answer SLVERR and change
       no register.
     - passes
   * - ``top_axil_backpressure``
     - Concurrent reads and writes of the same registers with random
       valid and ready delays. A read returns the last write whose final
       handshake is not after its address handshake.
     - passes
   * - ``top_sample_time``
     - ``tready`` high in every cycle out of reset. ``TIME_LO`` equals the
       accepted beat count with the stream stopped and lies between the
       counts at the read's two handshakes while it runs. ``TIME_HI`` is
       latched by the ``TIME_LO`` read.
     - passes
   * - ``top_sat_count``
     - Saturated in-slot samples for every ``REQUANT`` value, idle beats not
       counted, the shift taken at slot starts only, clear by a full-strobe
       write, no clear by a partial strobe or a read.
     - passes
   * - ``top_reset_mid_traffic``
     - Reset at a random time during register and sample traffic. Every
       ready and valid output and ``irq`` are low in every reset cycle,
       every register returns to its reset value and the sample counter
       restarts.
     - passes
   * - ``top_first_cycle``
     - A read, a write and a sample beat in the first cycle with ``rst_n``
       high are accepted in that cycle, and the beat gets sample time 0.
     - passes
   * - ``top_irq_idle``
     - ``irq`` stays low and ``IRQ_STATUS`` zero with any enable when no
       source fires. W1C of zero bits.
     - passes
   * - ``top_acq_f1``, ``top_acq_f32``
     - Acquisitions at F = 1 (N = 1,024, Nth = 1, step N) and F = 32
       (Nth = 2, step 30N, signal in segment 15), records and result
       registers compared with the bit-exact model.
     - passes
   * - ``top_job_reject``
     - Every rejection reason 1 to 13 and 15, two variants each, with the lowest
       code reported, ``JOB_RESULT`` and interrupt 3, ``irq``, a queued job
       in ``STATUS`` and the link-busy rejection.
     - passes
   * - ``top_meas_backpressure``
     - Aborted queued jobs give aborted records. With ``tready`` low eight
       records are held and two are dropped (``RECORD_DROPS``, interrupt
       5), then records drain under random backpressure, none lost.
     - passes
   * - ``top_acq_reset_mid_search``, ``top_acq_reset_mid_search_clean``
     - The ``worked`` or ``clean`` job is reset alone one to three frame
       times after its capture, with the link active and the engine busy.
       A ``STATUS`` read in the first cycle with ``rst_n`` high is accepted
       in that cycle and reads zero, ``RES_STATE`` is zero and no record
       appears. The same job then runs again and must match the bit-exact
       model like the acquisition tests below.
     - passes

Acquisition tests
~~~~~~~~~~~~~~~~~

Each test below compares the acquisition record and the result registers
with the bit-exact model field by field (state, timestamp, carrier word,
bin, ``Ns``, segment, chips, fraction, metric), checks that the detected
phase is within a chip of the injected one, that ``BANK_ERROR`` is zero and
that the done interrupt is pending. The case name is the ``+case`` plusarg
of ``gen.py``.

.. list-table::
   :header-rows: 1

   * - Case
     - Scenario
     - Status
   * - ``worked``
     - The reference document's worked case: SNR -10 dB, N = 4,096, F = 8,
       k = 200, Nth = 2.
     - passes
   * - ``clean``
     - Noise-free signal, N = 1,024, F = 6, Nth = 4: two equal peaks
       ``N`` apart in each channel.
     - passes
   * - ``k_one``, ``k_n``
     - Peak position k = 1 and k = N (d = 1 and d = 0).
     - passes
   * - ``relpos_zero``
     - F = 3, Nth = 2, true phase at segment 0 with d = 0, which relies on
       the post-process.
     - passes
   * - ``fold_wrap``
     - A replica whose segments cross the end of the code.
     - passes
   * - ``data_flip_mid``, ``data_flip_sub``
     - A data sign change at the middle of channel 1 and inside a
       sub-block.
     - passes
   * - ``window_nth{2,3,4}_{start,end}``
     - Noise-free true phase at the first and last chip of a one-step
       window at Nth = 2, 3 and 4.
     - passes
   * - ``false_alarm``
     - Nth = 1 with a low peak threshold: a noise cell passes the peaks,
       fails the confirmation threshold, and the search goes on to detect
       the signal with no ownership error.
     - passes
   * - ``noise_nth1``
     - Noise only, Nth = 1, threshold set. The candidate count is printed
       by ``gen.py`` and the job must end not found.
     - passes, no candidate in 8 cells
   * - ``random``
     - Constrained-random acquisitions at K = 1 across N, F, Nth, L and
       taps, with the signal in a random cell and bin.
     - seeds 1 to 4 pass
   * - ``rate_nth2``, ``rate_nth4``
     - Search rate at N = 4,096, F = 10, K = 1, full code, noise only.
       ``RES_CYCLES`` with one bin gives the first bin and with four bins
       the steady state, against 64,000 cycles per bin. The activation
       counter includes the capture (``4*N*K`` cycles with no stream gap),
       which the limit adds. The one-bin job at Nth = 4 is not held to the
       limit, because the short capture leaves two of its six replicas to
       the first bin. It runs with the generator's 5 % random stream gaps.
     - passes

Input folding tests
~~~~~~~~~~~~~~~~~~~

The tests of a folded job (``JOB_CTRL[26:25]``, fold factor P) run in
``dv/tb`` and compare the record and the result registers with the
bit-exact model as the acquisition tests above do. The generator refuses a
case at P above 1 when the model has no fold factor, so such a test fails
instead of passing on P = 1 results. Unless the table says otherwise, the
jobs are one step and one bin at N = 1,024, K = 1, F = 8 and Nth = 2, and
the Doppler step is ``2^32/(2*P*N*K)``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_fold_detect_p2_m13db_{1,2}``, ``top_fold_detect_p4_m16db_{3,4}``
     - N = 4,096, K = 1, F = 16, Nth = 2, true phase at segment 3 and
       position 1,234, at -13 dB per sample with P = 2 and -16 dB with
       P = 4. Code phase, bin, segment, metric and state against the model
   * - ``top_fold_detect_p1_m13db_{1,2}``, ``top_fold_detect_p1_m16db_{3,4}``
     - The same seeds and signal at P = 1, for comparison (the model
       detects at -13 dB and misses both seeds at -16 dB)
   * - ``top_fold_k2_p2``
     - K = 2 with P = 2, half a chip past the chip edge
   * - ``top_fold_nkp16384_p2``, ``top_fold_nkp16384_p4``
     - ``N*K*P`` of 16,384: N = 4,096 with K = 2 and P = 2 (F = 6), and
       N = 4,096 with K = 1 and P = 4 (F = 10), at -10 dB
   * - ``top_fold_k_one_p2``, ``top_fold_k_n_p2``, ``top_fold_k_one_p4``
     - Peak position k = 1 and k = N at P = 2, and k = 1 at P = 4
   * - ``top_fold_relpos_zero_p2``, ``top_fold_relpos_zero_p4``
     - The smallest F with coverage (``2P + 1``), true phase at segment 0
       with d = 0
   * - ``top_fold_code_end_p2``
     - Replica and capture across the end of the code
   * - ``top_fold_slot_end_p2``
     - The slot of the job's link ends 1,500 samples after the capture,
       while the capture is searched, and a slot of another link follows
   * - ``top_fold_data_flip_p2``, ``top_fold_data_flip_p1``
     - A data sign change at channel-1 sample ``N + d`` with d = N/2 at
       0 dB. At P = 2 the stated outcome is a miss (channel 1 has no peak
       and the two peaks of channel 2 count once), at P = 1 a detection.
       The generator fails if the model disagrees with the stated outcome
   * - ``top_fold_abort_resume_p2``
     - An abort 3,000 cycles into the search of the first slot (record
       state 5, no bank error), then the same registers submitted again.
       The next slot is captured with the window moved by the time since
       ``JOB_REF_TIME``, and the detection in step 2 must equal the model's
   * - ``top_fold_resume_p2``
     - A budget of one cell an activation at P = 2 (three steps), so the
       job parks and resumes on later slots with the window moved by the
       elapsed time, and detects in the third activation
   * - ``top_exc_fold_carrier_p2``
     - Excision at P = 2 (five frames a phase) with a carrier halfway
       between bins 20 dB above the noise. The cleaned capture is compared
       word for word
   * - ``trk_fold_handoff_track_p4``
     - In ``dv/trk``: acquisition at P = 4 (N = 1,024, F = 10), the
       handoff pass over the whole capture of ``10*N*K`` samples, then 24
       live slots. The link must be in track (state 3) at the end, as in
       the tracker model, with every record against the model
   * - ``trk_handoff_fold_p4``, ``trk_handoff_fold_p2_k2``
     - In ``dv/trk``: acquisition of a clean signal at P = 4 (K = 1,
       F = 9) and at P = 2 with K = 2 (F = 6), the handoff pass over the
       whole capture with its ``8*(P+1)`` dumps, and live slots until the
       model has held track for six. Every record against the model, and
       the last eight settled records within 1/256 chip of the signal
   * - ``top_job_reject``
     - Also reasons 17 to 20 at P above 1, three jobs each, and reason 7
       with a step one chip past ``C(F, Nth, P)`` that P = 1 would accept.
       Next to each reason a job at its limit is accepted (P = 4 with
       ``N*K*P`` of 16,384, Nth = 2 at P = 4, F = 9 at P = 4, excision at
       P = 2 with N = 4,096, a step of exactly ``C(F, Nth, P)``)
   * - ``top_fold_rate_p1``, ``top_fold_rate_p2``, ``top_fold_rate_p4``
     - Search rate at N = 4,096, F = 10, K = 1, Nth = 2, full code, noise
       only. A one-bin job and a two-bin job run on the same stimulus, and
       their difference is the steady bin. It must lie between the
       specification's ``(2KP + 2S)*N`` (replica kept) or ``(2KP + 3S)*N``
       (not kept) and 2 % above it: 40,960 cycles at P = 1 (S = 4),
       65,536 at P = 2 (S = 6, kept) and 229,376 at P = 4 (S = 16, not
       kept). The test prints the chips covered per bin (S times
       ``C(F, Nth, P)``). At P = 1 the steady bin and the one-bin job after
       its capture must also stay within 64,000 cycles

Measured figures
----------------

Search rate at N = 4,096, F = 10, K = 1, L = 131,071, with the capture of
16,384 cycles taken out of ``RES_CYCLES``. The replicas are kept and
computed during the capture, but a capture this short covers only about four
of them, so the first bin computes the rest. The steady bin is the
difference between the four-bin and the one-bin job over three bins. The
one-bin job at Nth = 4 has stream gaps (``rate_nth2``, ``rate_nth4``
above), and its figure is ``RES_CYCLES`` less 16,384. Without gaps the same
job takes 70,217 cycles after its capture end as well
(``top_exc_search_rate_nth4_fast``, excision off), because its first bin
waits on the replicas and not on the capture.

At one sample per cycle the one-bin jobs of this section with excision off
at P = 1 and P = 2 hold only when the slot's first beat comes 140 or more
cycles after the job is picked, as in every test here. Each cycle less adds
one, up to 139 (``doc/units/xt_seq.rst``, "Activation"). The jobs at
40 MS/s, with excision on and at P = 4 do not depend on it.

.. list-table::
   :header-rows: 1

   * - Nth
     - First bin
     - Steady bin
     - Mean over 4 bins
   * - 2
     - 45,641
     - 41,058
     - 42,204
   * - 4
     - 70,217
     - 57,442
     - 60,636

With excision on (``thr = 0x60``, noise only) the same jobs give the
figures below, in cycles from the capture end (``top_exc_search_rate_*``,
each run with excision off and then on in one test). Excision adds
nothing to the later bins, and the one-bin job is the same at 40 MS/s as
at one sample per cycle. The frames 0 run while channel 2 is captured, and
the tests at both rates check the added cycles against the bound given in
the xt_excise page (58,204 at Nth = 2 and 66,524 at Nth = 4).

.. list-table::
   :header-rows: 1

   * - Nth, sample rate
     - One-bin job, off
     - One-bin job, on
     - Added by excision
     - Steady bin, on
     - Mean over 11 bins, on
   * - 2, 40 MS/s
     - 45,409
     - 103,045
     - 57,636
     - 41,058
     - 46,693
   * - 4, 40 MS/s
     - 61,793
     - 127,621
     - 65,828
     - 57,442
     - 63,821
   * - 2, one per cycle
     - 45,641
     - 103,045
     - 57,404
     - 41,058
     - 46,693
   * - 4, one per cycle
     - 70,217
     - 127,621
     - 57,404
     - 57,442
     - 63,821

With the input folded, the same job (F = 10, Nth = 2, the largest peak
threshold so that no noise cell is verified) gives the figures below in
both simulators (``top_fold_rate_p1``, ``top_fold_rate_p2``,
``top_fold_rate_p4``). The one-bin job is counted after its capture of
``2(P+1)*N`` samples, and the steady bin is the difference between a
two-bin and a one-bin job. The P = 1 figures are those of the release.

.. list-table::
   :header-rows: 1

   * - P
     - S
     - Replica
     - One-bin job
     - Steady bin
     - Specification
   * - 1
     - 4
     - kept
     - 45,641
     - 41,045
     - 40,960
   * - 2
     - 6
     - kept
     - 70,217
     - 65,622
     - 65,536
   * - 4
     - 16
     - recomputed
     - 233,827
     - 229,474
     - 229,376

The implementation loss study (1,000 trials per point, -19 to -13 dB in
0.5 dB steps, whole-chip delays) gives Pd = 0.9 at -15.55 dB for the
bit-exact model and -15.66 dB for the floating-point model, a loss of
0.11 dB against the 0.5 dB target. With whole-chip delays every peak sits
at one position, so the agreement within one chip and the new magnitude
leave every trial's decision as it was. With a random fractional delay and
integrate-and-dump sampling (``--fractional``, 600 trials per point, -13
to -8 dB in 1 dB steps) Pd = 0.9 falls at -12.13 dB for the bit-exact model
and -12.19 dB for the floating-point model, a loss of 0.06 dB. The two
curves stay within 0.03 of each other from -19 dB up. Both lie about 3.4 dB
to the right of the whole-chip curves, mostly because a delay near half a
chip splits the correlation peak.

The excision study (``make loss``, second part) runs the worked case
(N = 4,096, F = 10, K = 1, Nth = 2, whole-chip delays) with ``thr = 0x60``
and ``REQUANT`` 3, 1,000 trials per point from -17 to -9 dB in 1 dB steps.
The interferer is 20 dB above the noise, and the slot's total level is kept
at 24 LSB rms per 8-bit component, so the interferer takes most of the
4-bit range. Each trial runs five detections: the bit-exact model with and
without excision, floating-point excision of the unquantized input,
floating-point excision of the same 4-bit capture, and the floating-point
search without excision. Pd = 0.9 falls at:

.. list-table::
   :header-rows: 1

   * - Interferer
     - Bit-exact, excision
     - Bit-exact, none
     - Float, excision
     - Float, excision of the 4-bit capture
     - Float, none
   * - none
     - -15.28 dB
     - -15.32 dB
     - -15.43 dB
     - -15.34 dB
     - -15.43 dB
   * - carrier on a bin
     - -12.08 dB
     - not reached (Pd 0.59 at -9 dB)
     - -15.05 dB
     - -12.21 dB
     - not reached
   * - carrier halfway between bins
     - -12.01 dB
     - not reached (Pd 0.02)
     - -15.11 dB
     - -12.12 dB
     - not reached
   * - band of 1 % of the sample rate
     - -11.92 dB
     - not reached (Pd 0.00)
     - -15.14 dB
     - -12.13 dB
     - not reached

The excision path (bit-exact against floating point on the same capture)
loses 0.06, 0.13, 0.11 and 0.21 dB, within the 0.5 dB target. Against
floating-point excision of the unquantized input the loss with an
interferer is 2.97 to 3.22 dB, of which 2.84 to 3.01 dB is the 4-bit
capture's and not the excision's, which misses the target (README known
issues). On noise alone, excision at 0x60 costs 0.04 dB in the bit-exact
model.

The parameter sweep runs jobs drawn across the ranges of the requirements
through the bit-exact model. A drawn job that xt_seq would reject is drawn
again, and the redraws are counted by reason code. Each setting is drawn
uniformly from the range below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Drawn from
   * - ``log2 N``, ``log2 K``, ``log2 P``, Nth, F
     - 10 to 13, 0 to 2, 0 to 2, 1 to 4, 1 to 32
   * - Code
     - degree D from 5 to 25, ``g_D = 1`` and the other taps at random,
       a nonzero ``CODE_INIT``, L from 1 to ``2^D - 1`` (in one job of
       eight from ``2^D`` to ``2^25 - 1``)
   * - Code step and window
     - step from 1 chip to ``C(F, Nth, P)``, span of one to three steps
       and at most L, start anywhere in the code
   * - Doppler
     - ``JOB_BINS`` from 1 to 255, ``JOB_STEP_FCW`` from half of
       ``1/(2*P*N*K)`` cycles per sample up to it, ``JOB_CENTER_FCW``
       anywhere
   * - Signal
     - -5 dB, within a quarter step of the centre of one of the job's
       bins, at a code phase in the window with a fraction of a chip, no
       code Doppler
   * - Thresholds
     - ``JOB_PEAK_THR`` 2,000 at Nth = 1 and 0 otherwise, ``JOB_EXCL``
       ``N/64``, ``JOB_CONF_THR`` five times the time-domain metric of
       noise

Random taps seldom give a primitive polynomial, so most codes repeat
within L. A job is correct when it is detected in the signal's bin at a
phase within one chip of the true phase or of a repeat of it, that is a
phase whose chips over the capture equal those of the true phase or their
inverse. A code is served when it meets the rule of the interface
specification (code configuration in "Register map"): L of at least
``max(F + 2, 5) * N`` chips and a register sequence that does not repeat
within L. Its length below is the shorter of L and the distance after
which the register repeats. The sweep prints every miss with its job, the
redraws by reason code and the share correct by each range. ``make sweep``
runs 200 jobs from seed 1 in 99 s on three processes. The run of 2,000
jobs from seed 1 (``make sweep SWEEP_CASES=2000``) took 933 s on three
processes.

.. list-table:: Correct phase and bin at -5 dB, target 95 %
   :header-rows: 1

   * - Jobs
     - ``make sweep``, 200 jobs
     - 2,000 jobs
   * - All
     - 37 (18.5 %)
     - 430 (21.5 %)
   * - N = 1,024, 2,048, 4,096, 8,192
     - 10 of 41, 14 of 58, 10 of 69, 3 of 32
     - 162 of 491, 146 of 566, 86 of 601, 36 of 342
   * - K = 1, 2, 4
     - 21 of 87, 9 of 74, 7 of 39
     - 198 of 935, 155 of 681, 77 of 384
   * - P = 1, 2, 4
     - 26 of 140, 8 of 40, 3 of 20
     - 324 of 1,457, 74 of 376, 32 of 167
   * - Nth = 1, 2, 3, 4
     - 10 of 74, 13 of 60, 5 of 33, 9 of 33
     - 123 of 667, 173 of 650, 74 of 361, 60 of 322
   * - F of 1 to 2, 3 to 4, 5 to 8, 9 to 16, 17 to 32
     - 0 of 1, 2 of 6, 4 of 28, 11 of 56, 20 of 109
     - 6 of 31, 13 of 64, 56 of 286, 113 of 547, 242 of 1,072
   * - Code length from 1, ``2^12``, ``2^15``, ``2^18`` and ``2^21``
       chips to the next
     - 9 of 111, 4 of 29, 11 of 31, 10 of 20, 3 of 9
     - 84 of 1,110, 72 of 290, 116 of 291, 106 of 204, 52 of 105
   * - Codes served
     - 5 of 19 (26.3 %)
     - 89 of 179 (49.7 %)
   * - Codes served, signal in bin 0, +1 or -1
     - none drawn
     - 11 of 12
   * - Codes not served
     - 32 of 181 (17.7 %)
     - 341 of 1,821 (18.7 %)
   * - ``JOB_BINS`` of 1 to 3, 4 to 255
     - 2 of 4, 35 of 196
     - 16 of 30, 414 of 1,970
   * - Doppler step 0.50 to 0.75, 0.75 to 1.00 of ``1/(2*P*N*K)``
     - 10 of 110, 27 of 90
     - 134 of 988, 296 of 1,012

The target is missed over these ranges, in two parts of them. Of the
1,821 jobs on a code that is not served, 766 end not found, 593 of them
among the 1,047 jobs with L below ``max(F + 2, 5) * N``, as the code
length study below shows for a strong signal. 156 end at a wrong phase,
135 of them a whole number of repeat distances from the true phase, where
the capture at one of the two phases spans the code end. 170 jobs of the
2,000 are correct only at a repeat.

On a served code 76 of the 90 misses are in the wrong bin. The search
stops at the first cell, in the bin order 0, +1, -1, +2 and so on, whose
candidate clears ``JOB_CONF_THR``, and refinement moves the result by at
most one bin. At -5 dB a bin two or more steps from the signal's,
searched before it, still gives a metric above five times that of noise,
the more so at a large ``N*K`` (16 of the 20 served jobs at ``N*K`` =
16,384 are in the wrong bin), and the job reports the right phase in that
bin or one next to it. Only a signal in bin 0, +1 or -1 has no such bin
ahead of it. The other 14 misses end not found, all at P = 1 with
``N*K`` of 8,192 or less and F of 13 or more, nine of them at Nth = 4,
where the folded peaks are too weak at -5 dB for Nth of them to agree.

With ``JOB_CONF_THR`` at half the metric ``2*(P+1)*N*K*r`` that the
xt_verify page gives for the signal (``--threshold signal``, 2,000 jobs,
1,589 s on two processes), 808 jobs are correct (40.4 %), and 141 of the
179 on served codes (78.8 %). At P = 1 a bin two steps from the signal's
then clears the threshold only with a Doppler step below 0.65 of
``1/(2*N*K)`` (6 served jobs in the wrong bin, none above). At P of 2 and
4 it still does (13 jobs), because the time-domain metric sums
sub-blocks of ``N*K`` samples and so tells bins apart only about ``2P``
steps away. 19 served jobs end not found, five more than at the noise
threshold, because at a delay near half a chip the true candidate's
metric is about half of ``2*(P+1)*N*K*r``.

Code length
~~~~~~~~~~~

``loss_study.py codes`` runs one-bin jobs of one shape at a strong signal
on codes of given lengths, each with a random primitive polynomial of the
smallest degree that holds the length, so that no code repeats within L.
At +10 dB and 40 jobs per length (``--snr 10 --trials 40``) the share with
the right phase is:

.. list-table::
   :header-rows: 1

   * - Job
     - Served from
     - Right phase by L
   * - N = 1,024, F = 4, Nth = 2
     - 6,144
     - 4 of 40 at 31 and 689 chips, 17 at 922, 20 at 1,126, 40 at 2,150,
       4,198, 6,042, 6,144 and 28,058
   * - N = 2,048, F = 32, Nth = 2
     - 69,632
     - 14 of 40 at 2.1 N, 25 at 6.3 N, 37 at 10.3 N, 40 at 12.3 N,
       20.3 N and 34 N
   * - N = 1,024, F = 16, Nth = 4
     - 18,432
     - none at 2.1 N and 6.3 N, 19 at 10.3 N, 32 at 14.3 N, 40 at 18 N
   * - N = 2,048, K = 2, P = 2, F = 20, Nth = 2
     - 45,056
     - 5 at 1.3 N, 24 at 6.3 N, 37 at 14.3 N, 40 at 18.3 N and 22 N
   * - N = 1,024, P = 4, F = 24, Nth = 1
     - 26,624
     - 40 at 1.3 N, 10.3 N and 26 N

No job gave a wrong phase, and every miss ended not found. Below the
served length the true phase gives peaks at several positions, and
whether Nth of them agree depends on how L falls against N. Some shorter
codes are found, and at Nth = 1 all of those tried, but only the served
length is stated in the specification.

Cover points
------------

Register accesses are covered by region, direction, strobe and response.
The acquisition cases cover Nth 1 to 4, F from 3 to 12, N of 1,024 and
4,096, peak positions 0, 1 and near ``N``, a fold across the code end,
data transitions, window ends, false alarm, noise only, a reset during a
search and rejection of every reason. For input folding they cover each
fold factor at activation, P = 2 with K = 2, ``N*K*P`` of 16,384 at P = 2
and 4, excision at P = 2, a handoff at P = 4, the X frame of window 3, a
detection at P = 2 and 4, a search at P = 2 that ends not found, and at
P above 1 a fold across the code end, a group at relative position 0, a
slot end during the search, an abort in the search and reasons 17 to 20. Code coverage comes from the runner's ``--coverage`` option.

Job queue tests
---------------

``dv/queue`` drives the same top-level interface with several links and
slots. Each link carries a continuous signal of its own code, so any slot can
be the capture, and the bit-exact model gives the outcome for each of the
first full slots of a link. A monitor bound into ``xt_seq`` reads only the
ports named in the sequencer page and logs captures, cell visits,
verification grants and results, because no port shows a cell visit. It
also logs each ``job_abort`` at the sequencer and every cycle in which a
descriptor is offered to the product unit and not taken.

A case can also give its stream beat by beat. Besides ``stream.hex``,
``gen.py`` then writes ``gaps.txt`` (cycles with ``tvalid`` low before a
beat) and ``commands.txt`` (a submission, an abort, a wait or a named mark
at a beat). The testbench drives one beat per cycle and runs each command
when the stream reaches its beat. A command that holds the stream keeps
``tvalid`` low until it has run, so a job can be submitted and armed while
no beats flow and the slot pattern that follows is driven exactly as
written. The test does its register checks at the marks.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``queue_eight_links``
     - Eight jobs of different sizes on eight links complete in the
       round-robin order of the sequencer page, each record, result
       register and interrupt against the model
   * - ``queue_budget_split``, ``queue_budget_one_cell``
     - A pass split by the budget visits every cell once and in order
   * - ``queue_budget_abort_resubmit``
     - An abort in the second activation, then a resubmitted job that
       covers every cell once
   * - ``queue_budget_false_alarm``, ``queue_budget_false_alarm_long``
     - A false alarm in every cell, every cell still visited once
   * - ``queue_capture_drop``, ``queue_slot_end_search``
     - A slot that ends during the capture (dropped, counted, retried) and
       one that ends as the search starts (stored data)
   * - ``queue_abort_stages``
     - An abort while queued, armed, capturing, searching and verifying
   * - ``queue_bank_wait``, ``queue_reject``, ``queue_reset_with_queue``
     - A job that waits for banks, every rejection reason 1 to 13, and a
       reset with eight jobs queued
   * - ``queue_abort_at_emit``, ``queue_abort_two_at_end``,
       ``queue_abort_twice``, ``queue_abort_after_park``
     - Aborts of queued jobs back to back, in the cycle of another abort's
       result, while the sequencer ends a job, twice for one link around a
       new submission, and in the cycle a parked job is queued again: one
       ABORTED result per aborted job, and later jobs run
   * - ``queue_abort_in_stop``, ``queue_error_in_drain``,
       ``queue_abort_in_flight``, ``queue_park_candidate``
     - A job that ends between a candidate and its grant, then a search
       that must finish (see "The hang")
   * - ``queue_abort_verify_sweep``, ``queue_abort_verify_behind``
     - Aborts written to ``JOB_CMD`` at points spread over the
       verification: the aborted record, then no bank error and no
       interrupt 6. In the second test a job of link 5 is queued behind
       and must detect as the model says
   * - ``queue_abort_first_bin_sweep``
     - Aborts one cycle apart over the first bin's search, around the
       first cycle in which the product unit has a descriptor offered and
       not taken, each giving the aborted record, then a job that detects
   * - ``queue_one_beat_slot``
     - A slot of one beat with ``tlast`` on the armed link 2 while a job
       of link 5 is queued. The capture is dropped and counted
       (``CAPTURE_DROPS``, interrupt 7), link 2 reads queued again within
       4,000 cycles, link 5 is armed next and detects, and link 2 then
       detects at its next full slot after arming, each against the model
   * - ``queue_slot_restart``
     - Link 2 armed, a slot of 1 to 3 beats ended by 1 to 3 beats of
       link 3, then a new slot of link 2 at 2 to 6 cycles after the first
       slot's start (nine cases, beats in every cycle). Every case ends
       detected against the model on a later slot of link 2, with one
       capture drop, no bank error and interrupt 6 clear

The abort sweeps run one job of link 3 on the default code (N = 1,024,
F = 4, Nth = 2, two bins of two steps, ``JOB_EXCL`` 16, ``JOB_WIN_START``
40,000) over slots of 4,196 beats every 4,696 beats, with a signal of 40 LSB
against 16 LSB of noise on each component, so the model detects it in the
first cell. In ``queue_abort_verify_behind`` each frame of 10,000 beats
holds a slot of link 3 at offset 100 and one of link 5 at offset 5,000.
Beats arrive in every cycle and the register port runs without delays, so
each trial is submitted 200 samples before a slot of its own and repeats
the same cycles up to its abort. The first trial runs to its result, and
its grant and verification result at the monitor give the verification
interval, or its first pending product descriptor gives the point of the
first-bin sweep. The abort of each later trial is placed from there, and
the last trial again runs to its result. A verification abort must reach
the sequencer as a ``verify_abort`` and a search abort must not. A memory
error during the verification takes the same path, but no legal use of the
ports makes a bank error, so these tests cover the abort alone.

Every wait in these tests has its own cycle watchdog, and a bound checker
(``dv/sva/xt_progress_sva.sv``) in every top-level test bounds each
handshake between the sequencer, the verifier, the wipe, the engine and
the spectrum writer.

Excision tests
--------------

The excision tests run in ``dv/tb`` (``+test=exc``, ``+test=exc_interrupt``,
``+test=exc_rate``, ``+test=exc_capture_interrupt`` and
``+test=exc_slot_drop``), ``dv/acq`` and ``dv/trk``, and their names start
with ``top_exc_``. The case generator (``dv/tb/gen_excise.py``) adds the
interferers to the slot at a stated level above the noise, keeps the
slot's total level at 24 LSB rms per 8-bit component, and runs the
bit-exact excision model (``dv/model/xt_excise.py``) inside the acquisition
model. Each test compares the record and the result registers as the
acquisition tests do, and also ``RES_EXCISE`` and the excision fields of
the record. The cleaned capture is compared word for word with the model's
capture words. For that comparison alone the testbench follows the writes
of the ingress channel at the shared memory's ports (``XT_TB_MEM`` in
``dv/tb/xt_tb_excise.svh``) and keeps those that the bank owner lets
through.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_exc_carrier_bin_n1024_k1``, ``top_exc_carrier_half_n1024_k2``,
       ``top_exc_two_carriers_n1024_k4``, ``top_exc_band_n8192_k1``,
       ``top_exc_carrier_half_n8192_k2``, ``top_exc_carrier_bin_n4096_k4``
     - A carrier on a frame bin, halfway between bins, two carriers and a
       band of 1 % of the sample rate, each 20 dB above the noise, at every
       K, with ``N*K`` of 16,384 in the last three. The first runs at
       ``thr = 0x40``, the others at 0x60.
   * - ``top_exc_worked``, ``top_exc_worked_off``
     - The worked case (N = 4,096, F = 8, -10 dB) with a carrier halfway
       between bins 20 dB above the noise: detected with excision, not
       found without it (the same seed and stimulus).
   * - ``top_exc_none``
     - The worked case with excision on and no interferer.
   * - ``top_exc_reject_thr``, ``top_exc_reject_order``
     - ``thr`` of 0x3F is rejected with reason 16, and a job that also
       fails check 1 reports reason 1.
   * - ``top_exc_budget``, ``top_exc_resume``
     - A budget that ends inside excision: every activation cleans its own
       capture and visits one cell, and the job ends not found after three
       activations, or detects in the second.
   * - ``top_exc_slot_end``
     - The first slot ends after channel 1, while the frames 0 may be in
       the engine. The capture is dropped and the next slot is cleaned.
   * - ``top_exc_handoff``, ``top_exc_handoff_track``
     - A detection with handoff from a cleaned capture. In ``dv/trk`` the
       tracker model takes the cleaned capture for the handoff pass, so
       the tracking records check that the tracker read it.
   * - ``top_exc_abort_*``, ``top_exc_memerr_*``, ``top_exc_reset_*``
     - An abort, a memory error at the port of the pass, or a reset at a
       time after the capture end meant to fall in the forward, scan,
       inverse or pack pass. ``top_exc_abort_capture`` and
       ``top_exc_memerr_capture`` strike 1,000 samples before the capture
       end, while frame 0 is in the engine and channel 2 is still
       captured. The cover points of
       ``dv/sva/xt_excise_cover.sv`` show which pass each one hit. An
       abort written during an inverse read reaches the excision unit as a
       flush two cycles after that read's done pulse, so
       ``c_exc_flush_inverse`` also counts a flush up to three cycles after
       an inverse read ends.
   * - ``top_exc_scale_low``, ``top_exc_scale_high``
     - A capture of zeros and one of full-scale random samples, the shifts
       0 and 15.
   * - ``top_exc_boundary_k2``, ``top_exc_boundary_k4``
     - A level at which the frames of one activation ask for different
       scales. Refinement must stay within 1/4 chip.
   * - ``top_exc_slow_clean_n1024_k1``, ``top_exc_slow_clean_n1024_k4``,
       ``top_exc_slow_clean_n4096_k1``, ``top_exc_slow_clean_n4096_k4``
     - A carrier halfway between bins 20 dB above the noise, with samples
       at about 40 MS/s (``+sample_gap=92``, a beat in 8 % of the cycles,
       12.5 cycles a sample on average). The cleaned capture is compared
       word for word. The log gives the cycle at which channel 1 of the
       capture is complete (``2*N*K`` samples, about ``25*N*K`` cycles
       after the capture start) and the owners of the capture banks then
       and halfway through channel 2.
   * - ``top_exc_slow_abort_half_*``, ``top_exc_slow_abort_scan_k1``,
       ``top_exc_slow_memerr_wipe_half_*``,
       ``top_exc_slow_memerr_engine_half_*``, ``top_exc_slow_reset_half_*``
     - At the same rate and N = 1,024, an abort, a memory error of the wipe
       or the engine-output port, or a reset ``+after_half`` samples after
       channel 1 is complete (40, 120 or 220 at K = 1, 150 or 300 at K = 4),
       while the frames 0 are in the engine or being scanned when they
       start at the first half (they leave the engine about
       ``(K + 1)*N + 6*log2(2N)`` cycles after it). The job ends aborted
       (5), with the error state (6) or in reset, with the excision fields
       zero and channel 2 still owned by the ingress port. A new job on the
       same link then takes the next slot, and its result and cleaned
       capture must equal the model's for that slot.
   * - ``top_exc_slow_abort_edge_k1``, ``top_exc_slow_memerr_engine_edge_k1``,
       ``top_exc_slow_memerr_wipe_edge_k4``
     - The same, but ``+delay`` cycles (7, 11 and 10) after the last sample
       of channel 1 is taken, about where the excision stage issues its
       first frame when it starts at the first half.
   * - ``top_exc_slow_slot_end_half_k1``, ``top_exc_slow_slot_end_half_k4``,
       ``top_exc_slow_slot_end_edge_k1``, ``top_exc_slow_slot_end_edge_k4``
     - At the same rate, the first slot ends 40, 150, 0 or 1 samples after
       channel 1 is complete (at 0 its last sample has ``tlast`` high).
       Before the next slot the job is queued again with no record,
       ``CAPTURE_DROPS`` is 1 and ``BANK_ERROR`` is 0. The next slot is
       captured and cleaned, and the result and cleaned capture must equal
       the model's.
   * - ``top_exc_search_rate_nth2_slow``, ``top_exc_search_rate_nth4_slow``,
       ``top_exc_search_rate_nth2_fast``, ``top_exc_search_rate_nth4_fast``
     - The search-rate jobs with excision off and then on, at 40 MS/s and
       at one sample per cycle. They print the cycles that excision adds
       and the cycles per bin beside those without it, and check the added
       cycles against the bound of the xt_excise page.

Tracking tests
--------------

``dv/trk`` runs acquisition, handoff and live tracking at the top level.
The bit-exact tracker model (``dv/model/xt_trk_model.py``) runs along the
stimulus and lists every context version of every link. A measurement
record must equal the propagation of one of the versions that its strobe
could have read, and the injected delay, carrier and rate are checked at
settled strobes. ``dv/unit/trk`` tests ``xt_trk`` alone against the same
model, with the real jump engine and a capture memory. The unit testbench
compares every dump that a lane hands to the loop processor, with the
phase step it applied, and every answer of the loop processor (rate,
carrier word, period and step) with the model's, word for word.

The slot-schedule tests read ``TRK_STATUS`` of every link after each round
and check the slots to track and the slots held on those readings. A probe
bound to ``xt_trk_loop`` counts the gate closures of each link on the
context writes, and the count over the readings must equal the model's.
The same probe keeps the indicator's slot count of each link's last
write, which a test can read beside ``TRK_STATUS``.
Each of these tests prints, per link, the slots to track, the slots held,
the gate closures and the state changes.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``trk_handoff_track``
     - Acquisition, handoff pass, coarse records before the first live
       slot, live tracking
   * - ``trk_ranging_k1``, ``trk_ranging_k2``, ``trk_ranging_k4``
     - Noise-free ranging at 64 LSB, eight fractional delays each
       (``trk_ranging_k1`` is a listed known failure)
   * - ``trk_ranging_worst_k1``, ``trk_ranging_worst_k2``,
       ``trk_ranging_worst_k4``
     - Noise-free ranging at 96 LSB at the worst delays of ``make ranging``
       for each K, and at 127/256 and 242/256 chip
   * - ``trk_doppler_aided``
     - Code and carrier Doppler with the carrier-aided DLL
   * - ``trk_handoff_during_live``
     - A handoff pass while another link has live slots, no sample dropped
   * - ``trk_slot_switch_strobes``
     - Back-to-back slots of different links, strobes around slot ends and
       close together
   * - ``trk_lock_loss_fallback``
     - A carrier jump in track (FLL fallback to state 2), then noise with the
       reset ``TRK_CN0_THR`` committed (-88 in pull-in, where the link is
       when the noise starts): interrupt 4 must come within the 8 full dumps
       of ``TRK_LOCK_COUNT[7:0]`` from the start of the noise, and the link
       ends in state 4
   * - ``trk_data_flip``
     - A data transition inside an integration period
   * - ``trk_pullin_limit``
     - Handoff at plus and minus half a Doppler step, then one live slot of
       400,000 samples on a 4,096-sample pull-in period that must reach
       track, with ``TRK_LOCK_COUNT`` of 0x1102 and ``n_min`` of 2 (the six
       blocks of the slot), and rejection reason 15 just above and at the
       limit
   * - ``trk_pullin_steps_n1024``, ``trk_pullin_steps_n4096``,
       ``trk_pullin_steps_n8192``
     - Handoffs at the step ``2^32/(2*N*K)`` for each legal K, residual at
       plus and minus half a step, reaching track in slots of 4,500
       samples every 9,000
   * - ``trk_eight_links_96lsb``, ``trk_eight_links_m10db``
     - Eight links in turn, slots of 4,500 samples in every 36,000: state 3
       with both locks held for 20 further slots, no lock-lost interrupt,
       settled records within 1/256 chip noise-free. At -10 dB per sample
       and the reset gains, ``TRK_STATUS`` is read after every round, and
       every link must reach track within 30 of its slots and then hold it
       with both locks for 20 more
   * - ``trk_two_links_96lsb``, ``trk_two_links_m10db``,
       ``trk_uneven_slots_m10db``
     - Two links in turn, and slots of three or four periods that end just
       after a period starts, with the skipped count read against the
       model. ``trk_two_links_m10db`` and ``trk_uneven_slots_m10db`` check
       the same bounds as ``trk_eight_links_m10db``
   * - ``trk_eight_links_no_tlast_m10db``
     - Eight links in turn at -10 dB per sample on slots of four whole
       periods (4,096 samples in every 36,000) that end by ``tuser[3]``
       falling without ``tlast``. Every slot end closes a block through the
       lane's end mark, and the test checks the same bounds as
       ``trk_eight_links_m10db``
   * - ``trk_eight_links_hold100_m10db``
     - Eight links in turn at -10 dB per sample and the reset settings:
       track within 30 slots, then 100 slots in track with both locks. No
       gate closure and no fall out of track is allowed after a link
       reaches track, and both are counted and printed
   * - ``trk_pullin_period_256``, ``trk_pullin_period_512``,
       ``trk_pullin_period_1024``, ``trk_pullin_period_2048``,
       ``trk_pullin_period_4096``
     - Two links in turn at -10 dB per sample, the reset gains and the
       reset pull-in threshold ``TRK_CN0_THR[31:16]`` of -88 at each pull-in
       period, with -96 in track at 256 and 512 samples and -128 at the
       longer periods. The slots hold
       at least three periods (4,500 samples, and 6,500 and 12,500 at 2,048
       and 4,096). Track within 30 slots, held with both locks for 20 more
   * - ``trk_eight_links_pullin_256_m10db``,
       ``trk_eight_links_pullin_256_three_periods_m10db``,
       ``trk_eight_links_pullin_1024_three_periods_m10db``,
       ``trk_eight_links_pullin_4096_m10db``,
       ``trk_eight_links_pullin_4096_three_periods_m10db``
     - Eight links in turn at -10 dB per sample and the reset pull-in
       threshold of -88 (-96 in track at 256 samples, -128 at the others)
       at pull-in periods of 256, 1,024 and 4,096 samples, on slots of 4,500
       samples and on slots just over three of the longer period (3,109
       samples, and 12,500 and 12,325 at 4,096, where the frame grows to
       100,000 and 98,600 samples and ``TRK_FREQ_THR`` takes ``FT`` of
       ``1/(4*G)`` for it). Track within 30 slots, held with both locks for
       20 more (10 at 4,096)
   * - ``trk_handoff_alias_n1024_m10db``
     - Three links in turn at -10 dB per sample, handed off at ``N`` of
       1,024 with the carrier word zero, one and two alias spacings
       ``1/(2*G)`` off the signal. No record with carrier lock may carry a
       word nearer an alias than the true carrier, every link must reach
       track within 30 slots and hold it for 20, and settled records must
       have the carrier within ``1/(8*G)``. The indicator, gate, slot
       count and integrator error of the model are printed per slot
   * - ``trk_slots_without_pair_m10db``
     - Slots of fewer than two full dumps: the generator checks in the
       model that each moves neither the indicator's slot count nor
       carrier lock, that the integrator and the indicator move only by the
       first dump's slot-rate term (no FLL step), and that the first dump
       answers with its phase step, which reaches the written carrier
       phase. ``TRK_STATUS`` is read against the model after every round:
       a link with only such slots stays in state 2 without carrier lock,
       and a link in track holds state 3 with both locks. Slots of exactly
       two periods form one pair and close a block. Both links then reach
       track on full slots
   * - ``trk_false_lock_one_spacing``, ``trk_false_lock_two_spacings``,
       ``trk_false_lock_one_spacing_m10db``,
       ``trk_false_lock_two_spacings_m10db``,
       ``trk_false_lock_three_spacings_m10db``
     - Two links in turn, noise-free at 96 LSB and at -10 dB per sample.
       Once both are in track (within 60 slots, a set-up step whose bound
       is the pull-in tests' check), each carrier moves at a slot start by one,
       two or three alias spacings ``1/(2*G)`` (``G`` of 36,000 samples), one link up
       and one down, with its phase at that slot start kept. The phase then
       lines up at every later slot start with what the tracker carries,
       which is the false lock that the handoff cannot produce, because the
       pass's FLL removes a bin error of that size. Carrier lock must clear
       within 16 slots, and the link must be back in track within 60 slots
       of the move, held for 5, with frequency words within ``1/(8*G)`` of
       the new carrier
   * - ``trk_freq_step_three_spacings``
     - As above at -10 dB per sample, with a carrier step of three spacings
       at sample 2,000 of a slot
   * - ``trk_slotted_loss_fallback``
     - One link's signal removed for one slot (fallback to pull-in and
       back to track) and for three (lock lost, interrupt 4)
   * - ``trk_pass_beside_live_nk16384``
     - A handoff pass at ``N*K`` = 16,384 while a live link streams: no
       live dump lost, pass cycles and loop cycles per dump printed
   * - ``trk_stop_generations``
     - Stops during a handoff pass, in a live slot, and while a dump is in
       the loop processor, each followed by a new job for the link
   * - ``trk_lock_loss_noise_reset``
     - A noise-free signal at a 0.2-chip delay followed, after a slot gap,
       by one slot of 30 LSB noise at the reset settings: code lock lost at
       the model's dump and within 8 full dumps of noise, then a new job
       for the link
   * - ``trk_vanish_pullin_512``
     - One link at -10 dB per sample pulling in on 512-sample periods at
       the reset thresholds, one slot of 4,500 samples in every 36,000.
       After its first live slot only noise of the same power arrives, and
       code lock must be lost (interrupt 4, state 4) at the dump of the
       model and within 18 full dumps of noise, the worst that the tracker
       specification gives for ``t_pull`` of 9 at the reset thresholds. The
       tracking threshold in pull-in takes 32 dumps at this seed
   * - ``trk_untagged_link_change_m10db``
     - Two links at -10 dB per sample whose slots of four periods run back
       to back with ``tuser[3]`` high and never carry ``tlast``: each slot
       ends on a period boundary when the next link (or an untracked filler
       link) starts. Both links must reach track within 30 slots and hold
       it for 2, with records and ``TRK_STATUS`` as the model's
   * - ``trk_untagged_block_close``
     - One link, noise-free, with slots of four and three periods that end
       on a period boundary when ``tuser[3]`` falls. The generator checks
       that the model leaves the same context as the same slot with
       ``tlast``, apart from ``rate0``, which the end mark keeps. The
       indicator count that the probe reads must move by one over every
       slot, with and without ``tlast``, and ``TRK_STATUS`` must equal the
       model's after each slot
   * - ``trk_pullin_signal_lost_256``
     - Eight links in turn at -10 dB per sample on 256-sample pull-in
       periods, the other settings at reset. Seven lose their signal after
       three slots in pull-in, and each must read state 4 once 96 full
       dumps of its noise have passed. The last link keeps its signal, and
       every status is compared with the model
   * - ``trk_job_during_handoff``, ``trk_tracked_reject_stop``
     - Reasons 9 and 14, and a job accepted after a stop
   * - ``trk_reset_mid_track``
     - Reset in mid-track and an access in the first cycle after it
   * - ``trk_reset_one_edge_handoff``, ``trk_reset_one_edge_stop``
     - Reset of exactly one clock edge after link 4 was handed off and
       tracked, or handed off and stopped. A write and a read of
       ``IRQ_ENABLE`` accepted together in the first cycle after it (both
       readies high, the read returns the written value), then every
       register at its reset value, a strobe without a record, and a new
       handoff
   * - ``trk_handoff_k1``, ``trk_handoff_k2``, ``trk_handoff_k4`` (unit)
     - Passes of ``4*N*K`` reads, then live slots and strobes
   * - ``trk_live_back_to_back``, ``trk_slot_end_mid_period``,
       ``trk_slot_end_link_change``, ``trk_strobe_overlap``,
       ``trk_strobe_around_slot_end``, ``trk_fifo_overflow``, ``trk_stop``,
       ``trk_reset_mid_slot``, ``trk_lock_loss`` (unit)
     - Slot switches, short dumps, slots of whole periods ended without
       ``tlast`` by the other link or by idle (every dump and end mark
       against the model), strobe overlap, backward propagation, FIFO drops
       against its rule, stop, reset and lock loss
   * - ``trk_reset_one_edge`` (unit)
     - Resets of a single clock edge two cycles after a handoff write, two
       cycles after a stop and after the live writes of a tracked link,
       then a handoff that tracks, with every bound checker live from the
       first cycle after each reset
   * - ``trk_stop_generation``, ``trk_pass_during_live``,
       ``trk_pull_short``, ``trk_short_left_out``, ``trk_strobe_races``,
       ``trk_handoff_noise``, ``trk_slots_without_pair``,
       ``trk_long_slot`` (unit)
     - Stops timed on lane dumps, a pass beside live slots, 256-sample
       periods at one beat per cycle, left-out dumps and the skipped count,
       strobes around writes, a pass over noise that ends in state 4,
       slots of fewer than two full dumps whose first dump's step reaches
       the written carrier phase, and one slot of 400,000 samples that
       closes blocks of 16 pairs, reaches track and changes period within
       the slot and ends on a left-out dump

The hang
--------

When a cell passes the peak test, the verifier's decision stage keeps the
candidate and ignores every later peak result until the verification ends.
In the earlier design only ``verify_abort`` cleared it, and the sequencer
raised that only in ``S_VERIFY``. A job that ended between a candidate and
its grant therefore left the candidate held. This happened on a job abort or
a memory error while the sequencer stopped or drained with a candidate to
verify, and on a candidate from frames still in flight when a search was
parked for its budget or aborted. The next search of any link then received
no cell result and waited in ``S_SEARCH`` for ever.

The sequencer now pulses ``verify_clear`` when a capture ends, and
``xt_top`` flushes the verifier with ``verify_abort`` or ``verify_clear``
(``doc/units/xt_seq.rst``, "Budget, abort and errors"). Every activation
starts with a capture, and the last cell result of an earlier search
arrives about 180 cycles after its last engine beat, long before the
``4*N*K`` beats of the next capture end. The sequencer checker asserts that
``verify_clear`` comes only with the move to ``S_PREP`` and that no cell
result arrives in ``S_PREP`` or ``S_PREP_WAIT``, which a stale result would
do first. An abort written to ``JOB_CMD`` lands after the grant
(``queue_abort_candidate``), so the stop and drain cases pulse the abort or
the error at the sequencer's port for one cycle. Each of these job queue
tests ends with a run that must complete, and each hung at the earlier
design in Verilator and in the team simulator, where the test watchdog
ended it:

.. list-table::
   :header-rows: 1

   * - Test
     - Path
     - Check after the path
   * - ``queue_abort_in_stop``
     - abort of link 6 in ``S_STOP`` after its candidate
     - link 7 detects as the model predicts
   * - ``queue_error_in_drain``
     - bank error in ``S_DRAIN`` with the candidate of link 6
     - error record, then link 7 detects
   * - ``queue_abort_in_flight``
     - register abort in the search on the last cell before a decoy, whose
       candidate arrives after the abort
     - the resubmitted pass visits every cell once
   * - ``queue_park_candidate``
     - budget of one cycle, so the search parks on step 1 with the decoy of
       step 2 in flight
     - every cell visited once over four activations

Each test also checks that the candidate was still held in the verifier
after the job ended. The progress checker counted from a candidate to its
grant, so in the park case of the earlier design it reported the stale
candidate. A candidate from frames in flight waits for no grant, so that
count now stops while the engine is idle and at the next capture start.

Every path above needs an abort, an error or a budget, and
``acq_false_alarm_then_detect`` has none of them, so it does not explain the
one hung run of that test. The run
was looked for at the commit that first lists the hang. That test and its
seed give the same log in every run of either simulator, and in the team
simulator also with one and with three simulation threads. With other reset seeds and random initial
state (Verilator ``+verilator+rand+reset+2``, the team simulator with a
random two-state start of ``xt_top``), every run ended:

.. list-table::
   :header-rows: 1

   * - Commit and test
     - Runs
     - Cycles
     - Result
   * - 27f6a09, ``acq_false_alarm_then_detect``, seeds 1 to 400
     - 800
     - 24.6 million
     - pass
   * - 27f6a09, the same with 50 % stream gaps, seeds 401 to 700
     - 600
     - 21.1 million
     - pass
   * - 27f6a09, ``acq_random_2`` and ``acq_random_4`` cases, seeds 1 to 100
     - 400
     - 24.0 million
     - pass
   * - 63acde3, ``acq_false_alarm_then_detect``, seeds 1 to 200
     - 400
     - 12.3 million
     - pass
   * - 350b62d, ``acq_false_alarm_then_detect``, seeds 1 to 200
     - 400
     - about 12 million
     - every run ends; the metric differs from the model, whose verifier
       rules the design took in the next commit

Earlier, 2,050 runs of that test and of ``top_acq_false_alarm``,
``top_acq_reset_mid_search`` and ``top_acq_reset_mid_search_clean`` (1,700 in
Verilator, at least 72.6 million cycles, and 350 in the team simulator, 16.0
million cycles) and 686 more runs of the same tests ended as well.

The proofs of ``doc/formal.rst`` cover the sequencer's side of this path.
``seq_states`` proves, without a bound on the trace, that every state of the
job state machine is left within the answer time of the partner it waits
for, including the stop, drain, grant and verification after a false alarm
and an abort or error in any of them. ``seq_visits`` proves, without a bound, that the cells of a pass are visited
once and in order across parks, resumes, drops, false alarms and aborts.
Both take the verifier as a partner that answers every grant, so the held
candidate above is outside them. The cause of the one hung run remains
unexplained.

Gate-level simulation
---------------------

``make gates`` synthesizes the whole design at full size and runs two tests
on the netlist in the second simulator, in four states. The netlist is
compiled with the ASAP7 RVT cell models of the flow's platform
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``) with their specify blocks
off, and with the macro models of ``dv/macros``. No register or memory has
an initial value, so every run starts from X. The netlist and the logs go
to ``build/gates`` (``GATES_BUILD`` moves them). The runs are listed in
``dv/gate/runs.txt``, where a file list gives the testbench side of each
run and the script adds the netlist and the cell models, or ``rtl/xt.f``
for a run on the RTL. The target fails if any run fails, and prints the
time of each step.

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Checks
     - Cycles
     - Time
   * - ``trk_job_during_handoff``
     - netlist
     - The tracking test of that name, as ``dv/trk/tests.txt`` lists it,
       with the case files of ``dv/trk/gen.py`` and the testbench
       ``dv/trk/tb_xt_trk_top.sv``
     - 58,152
     - 83 s
   * - ``reset_x``
     - netlist
     - Control outputs known after a one-cycle reset from X
     - 357
     - 3 s
   * - ``reset_x_rtl``
     - RTL
     - The same, as a control
     - 357
     - under 1 s

In the last run synthesis took 121 s, the tracking test 83 s and the whole
target 3 min 27 s.
The tracking test takes 6 s on the RTL in the same simulator.

The tracking test is the shortest top-level test that hands an acquisition
at N = 1,024 and K = 1 to the tracker. It acquires link 3, refuses a second
job while the first is queued (reason 9) and during the handoff pass
(reason 14), streams four live slots with a strobe in each, and compares
the acquisition record and every measurement record with the bit-exact
models. It makes 199,156 checks on the netlist, as many as on the RTL. The
bound checkers of ``dv/sva`` are left out of the netlist runs, because the
modules that they bind into have no internal signals after synthesis.

``dv/gate/tb_xt_reset_x.sv`` drives every input to a known value from the
start and holds ``rst_n`` low for one cycle, the shortest reset of
``doc/interface.rst``. At the falling edge of the reset cycle every ready,
every valid and ``irq`` must be low. From the release on, the outputs
below are sampled at every falling edge, and an X or Z in any of them fails
the test. After 200 idle cycles the test writes ``IRQ_ENABLE`` and reads it
back, reads ``ID`` and ``IRQ_STATUS``, sends 32 beats outside any slot and
reads ``TIME_LO`` (32), pulses ``time_strobe`` and reads ``TRK_TRACKED``.
Every response must be OKAY and every read must return its expected value.
A port that is never sampled also fails the test.

.. list-table::
   :header-rows: 1

   * - Ports
     - Sampled
   * - ``s_axis_sample_tready``, ``s_axil_awready``, ``s_axil_wready``,
       ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``,
       ``m_axis_meas_tvalid``, ``m_axis_meas_tlast``, ``irq``
     - every cycle
   * - ``s_axil_bresp``
     - while ``s_axil_bvalid`` is high
   * - ``s_axil_rresp``, ``s_axil_rdata``
     - while ``s_axil_rvalid`` is high

With
``+reset_cycles=0`` the register port's readies and valids,
``m_axis_meas_tvalid``, ``m_axis_meas_tlast`` and ``irq`` stay X and both
runs fail. The tracking test fails on the netlist with
``+perturb=record_frac`` (every record differs from its expectation), and
also on a copy of the netlist in which one bit of the strobe unit's chip
register is held constant (two of the four records differ in their chip
field).

Studies
-------

``dv/model/loss_study.py`` runs outside the test suite, on all cores:

* ``python3 dv/model/loss_study.py loss --trials 1000 --low -19 --high -13
  --step 0.5`` estimates Pd at
  Nth = 2 for the bit-exact and the floating-point model at each SNR point
  (N = 4,096, F = 10, one cell, seeded trials) and prints the SNR at
  Pd = 0.9 for both and the loss, against the 0.5 dB target. Add
  ``--fractional`` for a random fractional code delay with
  integrate-and-dump sampling.
* ``python3 dv/model/loss_study.py sweep --cases 200`` (``make sweep``)
  draws jobs across the ranges at -5 dB for the bit-exact model, prints
  every miss with its job and seed and the redraws by reason code, and
  reports the share of correct phase and bin, overall and by range,
  against the 95 % target. ``--threshold signal`` sets ``JOB_CONF_THR`` at
  half the signal's metric instead of five times that of noise.
* ``python3 dv/model/loss_study.py codes --log2n 10 --folds 4 --nth 2
  --snr 10 --trials 40`` runs one-bin jobs of one shape on codes of the
  lengths in ``--lengths`` and prints, per length, the jobs with the right
  phase, not found and with a wrong phase.
* ``python3 dv/model/fold_study.py loss --trials 1000`` (the last part of
  ``make loss``) gives the SNR at Pd 0.9 of both models at ``P`` = 1, 2
  and 4 with the signal at the centre and at the edge of a bin of
  ``1/(2*P*N*K)``, the loss against the 0.5 dB target and the gain over
  ``P`` = 1. Its other studies (``falsealarm``, ``doppler``,
  ``codedoppler``, ``transition``) and their figures are on the page
  "Input folding performance".
