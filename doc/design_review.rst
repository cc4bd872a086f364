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
     - ``peak_threshold``, ``seq_reject`` (reason 8), ``top_acq_noise_nth1``
       and ``acq_noise_nth1`` (noise-only search at Nth = 1 with the
       threshold set, ending not found).
   * - R2
     - Ownership of the capture passes to the verifier, so xt_wipe's reads
       for the verifier are blocked and every candidate looks like noise.
     - high
     - Ownership belongs to memory ports. The wipe port keeps the capture
       through search and verification, and a false alarm changes no owner.
     - ``top_acq_false_alarm`` and ``acq_false_alarm_then_detect`` (a false
       alarm, then the real detection, with ``BANK_ERROR`` read as
       zero).
   * - R3
     - One code generator would be shared by fold, verifier and tracker
       while a search overlaps a tracked slot of another link.
     - high
     - A shared jump engine whose requests carry the code configuration,
       with generators owned by each consumer and tracker requests first.
     - ``codegen_random_mixed`` (three jump clients contending, tracker
       first). The top-level test with a tracked slot needs tracking
       and is not built yet.
   * - R4
     - A new job activates while the tracker still reads the previous
       capture at handoff, and overwrites it.
     - high
     - A job activates only when the engine has drained and every bank of
       its map is free.
     - ``seq_blocked`` (activation waits while a bank of the map is owned).
       The two-link handoff test needs tracking and is not built yet.
   * - R5
     - A step's window starts N chips before its replica base. With
       W = 0, span 32,768 and Nth = 3 the phase 32,700 is never found.
     - high
     - Bases are ``W + N + s(F-2)N`` for Nth up to 3 and ``W + s(F-4)N``
       for Nth = 4, and the sequencer specification states each step's
       window.
     - ``top_acq_window_nth2_start`` to ``top_acq_window_nth4_end`` and
       ``acq_window_ends_nth2`` to ``acq_window_ends_nth4``.
   * - R6
     - The step is not checked against F and Nth. F = 4, Nth = 4 gives a
       zero step and a pass that never ends.
     - high
     - The sequencer computes the coverage ``C(F, Nth)`` and rejects a zero
       step (6), a step above C (7) and a pair with no coverage (5).
     - ``seq_reject`` and ``top_job_reject`` (every reason code).
   * - R7
     - A data transition cancels the whole-block time-domain correlation
       of the true candidate.
     - high
     - The verifier's correlators dump every ``N*K`` samples and the
       metric sums sub-block magnitudes over both channels.
     - ``verify_data_transition``, ``top_acq_data_flip_mid``,
       ``top_acq_data_flip_sub`` and ``acq_data_transition``.
   * - R8
     - A budget shorter than one cell plus verification livelocks on the
       cell that holds the signal.
     - high
     - The budget is checked at cell boundaries only, a started
       verification finishes, and every activation completes one cell.
     - ``seq_budget`` (the job completes in a bounded number of activations,
       each visiting at least one cell).
   * - R9
     - At Nth = 4 the step of 24,576 chips gives S = 6 and 81,920 cycles
       per bin against the 64,000 target.
     - medium
     - The replica spectra are kept across bins when they fit, so a bin is
       ``2K + 2S`` frames.
     - ``seq_rate_nth2``, ``seq_rate_nth4``, ``top_acq_rate_nth2_first`` to
       ``top_acq_rate_nth4_steady``, and ``acq_search_rate_nth2_slow``
       and ``acq_search_rate_nth4_slow``.
   * - R10
     - The engine's delay lines need a read and a write every cycle on
       single-port RAM.
     - high
     - Long delay lines are half-depth, double-width single-port RAMs
       written on even cycles and read on odd cycles.
     - ``fft_b2b_16384`` (back-to-back 16,384-point frames with no gap).
       Synthesis mapping of the macros is not run yet.
   * - R11
     - One accumulator shared by early, prompt and late cannot keep up
       with one sample per cycle.
     - medium
     - Early, prompt and late accumulate in parallel, time-multiplexed
       across links, with a sample FIFO sized for slot-start latency.
     - Not built yet (tracking).
   * - R12
     - After a false alarm or a resume at step 2, a kept replica whose H
       frame was discarded in flight is never recomputed, so step 2 is
       searched against stale data in every bin.
     - high
     - A valid bit per replica slot, cleared at activation and set when the
       slot is completely written. An H frame is issued before any product
       whose replica is not valid, in any bin.
     - ``seq_false_alarm`` (every cell visited once after false alarms, with
       the replica slots' valid bits).
   * - R13
     - Early, prompt and late correlators cannot resolve 1/256 chip at an
       integer number of samples per chip with rectangular chips, because
       delays within one sample interval give identical samples.
     - high
     - The input is specified as band-limited by the front end, the
       replica is weighted at chip edges by the code-phase fraction, and
       the discriminator is corrected for that pulse. Tests use fractional
       delays at zero code Doppler for each K.
     - Not built yet (tracking). The rule is in the tracking page, and the
       signal generator already band-limits the chips.
   * - R14
     - A handoff pass over the stored capture needs the tracker's only
       correlator set while another link's slot is live, so the sample
       FIFO overflows or the capture banks stay owned.
     - high
     - The stored-capture pass gets its own code generator, carrier NCO
       and accumulators and uses correlator cycles that live samples leave
       free.
     - Not built yet (tracking). The rule is in the tracking page.
   * - R15
     - With K above 1 and the chip boundary between polyphase samples, the
       two phase peaks fall at d and d + 1, so exact agreement fails and
       Nth = 4 detects about 56% of the time.
     - high
     - For K above 1, positions within one chip, circular modulo N, agree,
       and the strongest is used as d. Refinement over plus or minus K
       samples finds the exact phase.
     - The rule is in the verifier specification and applies at every K,
       including K = 1 where a half-chip delay splits the peak:
       ``verify_halfchip_nth4``. Polyphase input is not tested end to
       end yet.
   * - R16
     - At Nth = 1 the true peak and a noise peak form two groups of one,
       the wrong one is verified, fails, and the cell is marked visited.
     - high
     - Every distinct group with at least Nth members is verified,
       strongest first, and the cell is finished only when one is
       confirmed or all have failed.
     - ``verify_two_groups_first_fails``.
   * - R17
     - At Nth = 4 a pass split into short activations pays the replica
       frames in every activation, 69,632 cycles per bin with two bins per
       activation.
     - medium
     - The kept replicas are computed while the capture fills, when the
       engine is idle, so every bin costs 57,344 cycles.
     - ``seq_rate_split_nth2`` and ``seq_rate_split_nth4`` (a pass split into
       two-bin activations stays under 64,000 cycles per bin).
