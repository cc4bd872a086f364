Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had no part in it and worked concrete cases through it step by step. A
second review of the same plan added the cases from R12 on. Each row gives
the failing case, its severity, the fix now in the design, and the test or
run that covers it. A row whose test does not exist yet says so.

Severity is *high* where the block would give a wrong result or never
finish, *medium* where a target is missed, and *low* where the cost is
performance only.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At Nth = 1 a lone peak is an agreeing group, so in noise every cell
       stops the engine for verification (about 120,000 cycles per bin at
       N = 4,096, F = 10 instead of 57,344).
     - medium
     - xt_peak sums ``|y|^2`` over the frame and a peak counts only if
       ``2N`` times its value clears the job's peak-to-mean threshold.
       A job with Nth = 1 and threshold 0 is rejected (reason 8).
     - ``peak_threshold_*`` unit tests; rejection reason 8 in the
       sequencer unit test. The noise-only top-level search at Nth = 1 is
       not built yet.
   * - R2
     - Ownership of the capture passes to the verifier, so xt_wipe's reads
       for the verifier are blocked and every candidate looks like noise.
     - high
     - Ownership belongs to memory ports. The wipe port keeps the capture
       through search and verification, and a false alarm changes no owner.
     - Sequencer unit test of the false-alarm path. The top-level test
       with a forced false alarm and the ownership-error counter is not
       built yet.
   * - R3
     - One code generator would be shared by fold, verifier and tracker
       while a search overlaps a tracked slot of another link.
     - high
     - A shared jump engine whose requests carry the code configuration,
       with generators owned by each consumer and tracker requests first.
     - Jump-engine unit test with three contending clients. The top-level
       test with tracking is not built yet (tracking is later work).
   * - R4
     - A new job activates while the tracker still reads the previous
       capture at handoff, and overwrites it.
     - high
     - A job activates only when the engine has drained and every bank of
       its map is free.
     - Sequencer unit test "activation blocked while banks owned". The
       two-link handoff test needs tracking and is not built yet.
   * - R5
     - A step's window starts N chips before its replica base. With
       W = 0, span 32,768 and Nth = 3 the phase 32,700 is never found.
     - high
     - Bases are ``W + N + s(F-2)N`` for Nth up to 3 and ``W + s(F-4)N``
       for Nth = 4, and the sequencer specification states each step's
       window.
     - Not built yet: noise-free top-level tests at both window ends for
       Nth = 2, 3 and 4.
   * - R6
     - The step is not checked against F and Nth. F = 4, Nth = 4 gives a
       zero step and a pass that never ends.
     - high
     - The sequencer computes the coverage ``C(F, Nth)`` and rejects a zero
       step (6), a step above C (7) and a pair with no coverage (5).
     - Rejection tests for every reason code in the sequencer unit test.
   * - R7
     - A data transition cancels the whole-block time-domain correlation
       of the true candidate.
     - high
     - The verifier's correlators dump every ``N*K`` samples and the
       metric sums sub-block magnitudes over both channels.
     - Verifier unit test with a transition inside a sub-block. The
       top-level corner case is not built yet.
   * - R8
     - A budget shorter than one cell plus verification livelocks on the
       cell that holds the signal.
     - high
     - The budget is checked at cell boundaries only, a started
       verification finishes, and every activation completes one cell.
     - Sequencer unit test with a short budget and the signal cell.
   * - R9
     - At Nth = 4 the step of 24,576 chips gives S = 6 and 81,920 cycles
       per bin against the 64,000 target.
     - medium
     - The replica spectra are kept across bins when they fit, so a bin is
       ``2K + 2S`` frames.
     - Cycles per bin printed by the sequencer unit test. The top-level
       measurement is not built yet.
   * - R10
     - The engine's delay lines need a read and a write every cycle on
       single-port RAM.
     - high
     - Long delay lines are half-depth, double-width single-port RAMs
       written on even cycles and read on odd cycles.
     - FFT unit test at 16,384 points with back-to-back frames. Synthesis
       mapping of the macros is not run yet.
   * - R11
     - One accumulator shared by early, prompt and late cannot keep up
       with one sample per cycle.
     - medium
     - Early, prompt and late accumulate in parallel, time-multiplexed
       across links, with a sample FIFO sized for slot-start latency.
     - Not built yet (tracking is later work).
   * - R12
     - After a false alarm or a resume at step 2, a kept replica whose H
       frame was discarded in flight is never recomputed, so step 2 is
       searched against stale data in every bin.
     - high
     - A valid bit per replica slot, cleared at activation and set when the
       slot is completely written. An H frame is issued before any product
       whose replica is not valid, in any bin.
     - Sequencer unit test of candidate, false alarm and resume.
   * - R13
     - Early, prompt and late correlators cannot resolve 1/256 chip at an
       integer number of samples per chip with rectangular chips, because
       delays within one sample interval give identical samples.
     - high
     - The input is specified as band-limited by the front end, the
       replica is weighted at chip edges by the code-phase fraction, and
       the discriminator is corrected for that pulse. Tests use fractional
       delays at zero code Doppler for each K.
     - Not built yet (tracking is later work). The acquisition refinement
       test uses a band-limited signal.
   * - R14
     - A handoff pass over the stored capture needs the tracker's only
       correlator set while another link's slot is live, so the sample
       FIFO overflows or the capture banks stay owned.
     - high
     - The stored-capture pass gets its own code generator, carrier NCO
       and accumulators and uses correlator cycles that live samples leave
       free.
     - Not built yet (tracking is later work).
   * - R15
     - With K above 1 and the chip boundary between polyphase samples, the
       two phase peaks fall at d and d + 1, so exact agreement fails and
       Nth = 4 detects about 56% of the time.
     - high
     - For K above 1, positions within one chip, circular modulo N, agree,
       and the strongest is used as d. Refinement over plus or minus K
       samples finds the exact phase.
     - Rule in the verifier specification. Polyphase input is not built
       yet, so the test is in the plan only.
   * - R16
     - At Nth = 1 the true peak and a noise peak form two groups of one,
       the wrong one is verified, fails, and the cell is marked visited.
     - high
     - Every distinct group with at least Nth members is verified,
       strongest first, and the cell is finished only when one is
       confirmed or all have failed.
     - Verifier unit test with two groups where the first fails.
   * - R17
     - At Nth = 4 a pass split into short activations pays the replica
       frames in every activation, 69,632 cycles per bin with two bins per
       activation.
     - medium
     - The kept replicas are computed while the capture fills, when the
       engine is idle, so every bin costs 57,344 cycles.
     - Not built yet: replica computation during the capture.
