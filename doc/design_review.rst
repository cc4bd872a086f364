Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had no part in it and worked concrete cases through it step by step. A
second review of the same plan added the cases from R12 on, and a review of
the rewritten tracking plan added T1 to T5. A second review of the
tracking plan, after the first tracker build, added T6 to T12. Reviews of
the carrier loop for the slot schedule and of interference excision added
T13 to T16 and E1 to E5, and the review of the slot-rate carrier loop
T17 to T21. A code review of that loop added T22 (a false lock seen in a
top-level tracking test), T23 and T24. The review of input folding added
F1 to F4. Each row gives the failing case,
its severity, the fix now in the design, and the test or run that covers
it. A row whose test does not exist yet says so.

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
       first) and ``trk_handoff_during_live`` (a handoff pass and its jumps
       while a tracked link of another code has live slots, every record
       compared with the tracker model).
   * - R4
     - A new job activates while the tracker still reads the previous
       capture at handoff, and overwrites it.
     - high
     - A job activates only when the engine has drained and every bank of
       its map is free.
     - ``seq_blocked`` (activation waits while a bank of the map is owned),
       ``seq_tracking`` (a queued job waits while the tracker holds the
       capture and starts only after ``ho_done``) and
       ``trk_handoff_during_live``.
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
     - ``trk_live_back_to_back`` (back-to-back slots of two links, FIFO
       fill measured) and ``trk_fifo_overflow`` (one beat per cycle, drops
       counted against the FIFO rule, interrupt 8). The FIFO covers a slot
       start at the specification's 40 MS/s and at one beat every five
       cycles, not at one beat per cycle (``doc/units/xt_trk.rst``).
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
     - ``trk_ranging_k1``, ``trk_ranging_k2`` and ``trk_ranging_k4``
       (noise-free, band-limited, 64 LSB, eight fractional delays each).
       At K = 1 the 127/256-chip delay misses by 0.041/256 chip, because at
       64 LSB the 8-bit samples cannot tell it from half a chip (a listed
       known failure); ``trk_ranging_k1_80lsb`` passes at 80 LSB.
   * - R14
     - A handoff pass over the stored capture needs the tracker's only
       correlator set while another link's slot is live, so the sample
       FIFO overflows or the capture banks stay owned.
     - high
     - The stored-capture pass gets its own code generator, carrier NCO
       and accumulators and uses correlator cycles that live samples leave
       free.
     - ``trk_handoff_during_live`` (a pass on the handoff lane while a
       live link keeps its slots, ``TRK_DROPS`` zero) and
       ``trk_handoff_k1``, ``trk_handoff_k2``, ``trk_handoff_k4`` (exactly
       ``4*N*K`` capture reads and one ``ho_done``).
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
       ``verify_halfchip_nth4``, and at the top ``top_acq_k2_split``,
       ``top_acq_k4_split``, ``top_acq_k2_agree_1`` and
       ``top_acq_k4_agree_1`` (peaks one chip apart agree) with
       ``top_acq_k2_agree_2`` and ``top_acq_k4_agree_2`` (two apart do
       not).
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
   * - T1
     - Early and late at a quarter chip put the discriminator zero up to
       about 51/256 chip from the true delay under the band-limited pulse.
     - high
     - Early and late exactly one sample either side of the prompt, where
       the zero is unbiased, with the early-minus-late difference projected
       on the prompt so that the code's partial autocorrelation cannot set
       its sign near a whole-chip delay.
     - ``trk_ranging_k1``, ``trk_ranging_k2``, ``trk_ranging_k4`` and
       ``trk_ranging_k1_80lsb`` (``trk_ranging_k1`` is a listed known
       failure, see R13).
   * - T2
     - A strobe latched before a slot end reads a context written a few
       samples later, and an unsigned elapsed time moves it by thousands of
       chips.
     - high
     - The propagator takes a signed elapsed time and moves a context
       forward or backward.
     - ``trk_strobe_around_slot_end`` (records propagated backward, compared
       with the model) and ``trk_slot_switch_strobes``.
   * - T3
     - 4-bit samples cannot resolve 1/256 chip.
     - high
     - The live lane takes the 8-bit samples from before requantization,
       and records from the handoff pass alone are flagged coarse.
     - ``trk_handoff_track`` (a strobe between handoff and the first live
       slot shows the coarse flag) and the ranging tests at 64 LSB.
   * - T4
     - The FLL cannot pull in half a Doppler step when the pull-in period is
       long.
     - high
     - Pull-in runs on its own period, and the handoff pass on ``N*K/4``
       samples. A handoff job whose step times that period exceeds 1/8
       cycle is rejected (reason 15), which keeps the residual at 1/16
       cycle per period, inside the FLL's range. Row T7 replaced the first
       form of the limit.
     - ``trk_pullin_steps_n1024``, ``trk_pullin_steps_n4096`` and
       ``trk_pullin_steps_n8192``, ``trk_pullin_limit`` (the rejection)
       and ``seq_tracking`` (the limit for several N and K).
   * - T5
     - A job for a link whose handoff pass is running is accepted, and two
       lanes then write one context.
     - high
     - A link counts as tracked from the detection that starts its
       handoff (reason 14), checked again at activation.
     - ``trk_job_during_handoff`` (reason 14 during the pass, reason 9
       while the handing-off job is active), ``trk_tracked_reject_stop``
       and ``seq_tracking`` (refusal at activation, state 7).
   * - T6
     - At 64 LSB a sample that straddles a chip edge by 127/256 chip is
       half an LSB, rounds to zero at every carrier phase, and reads as
       128/256 (1.041/256 chip measured).
     - medium
     - The ranging target holds from 96 LSB, where rounding alone gives at
       most 0.67/256 chip. The 64 LSB case stays as a listed known failure.
     - ``make ranging`` (every delay in 1/256-chip steps at each K and at 96
       and 127 LSB), ``trk_ranging_worst_k1``, ``trk_ranging_worst_k2``
       and ``trk_ranging_worst_k4`` at the worst delays, and
       ``trk_ranging_k1`` (known failure).
   * - T7
     - Reason 15 refused a handoff at the acquisition's own Doppler step
       (N = 1,024, K = 1, 1/2,048 cycle per sample, and the 1 kHz step at
       5 MS/s).
     - high
     - Pull-in periods down to 256 samples, the handoff pass on ``N*K/4``,
       and reason 15 only for a step above ``1/(2*N*K)``.
     - ``trk_pullin_steps_n1024``, ``trk_pullin_steps_n4096`` and
       ``trk_pullin_steps_n8192`` (the step at the limit for each K, the
       residual at plus and minus half a step, state 3 reached) and
       ``trk_pullin_limit`` (a step above the limit rejected, one at it
       accepted).
   * - T8
     - The first dump of a slot drove the FLL across the slot gap, at a
       gain about G/T too high, so every slot start undid the pull-in and
       eight links in turn never reached carrier lock.
     - high
     - The FLL measures only within a slot, the first dump of a slot
       restarts its reference, and that dump feeds the PLL integrator only
       when its phase error is below 1/8 cycle, with its term scaled by
       T/G.
     - ``trk_eight_links_96lsb``, ``trk_two_links_96lsb`` and
       ``trk_slotted_loss_fallback`` pass. ``trk_eight_links_m10db`` and
       ``trk_two_links_m10db`` are listed known failures: at -10 dB links
       reach track but do not all hold it.
   * - T9
     - The handoff lane filled the shared dump queue at a 256-sample pull-in
       period, so live dumps waited or were lost.
     - high
     - Two live entries and one handoff entry, live served first, and the
       handoff lane holds after each dump until its result is written.
     - ``trk_pass_beside_live_nk16384`` (pass at ``N*K`` = 16,384 beside a
       streaming live link, records equal to the model, pass cycles and
       loop cycles per dump printed) and ``trk_pass_during_live``.
   * - T10
     - A stop was undone by a later context write of a running pass, a
       live slot end, or a dump inside the loop processor.
     - high
     - Every context carries a generation that a handoff and a stop
       advance, and the store takes a write only at the current generation.
       A stopped pass writes nothing and releases its banks.
     - ``trk_stop_generations`` (stops during a pass, a live slot and a
       dump in the processor, then a new job for the link) and
       ``trk_stop_generation``.
   * - T11
     - With a static carrier phase the steady samples round as well, and at
       96 LSB and 45 degrees rounding alone gives 1.06/256 chip.
     - medium
     - The ranging target is stated with a carrier offset that turns the
       phase within the DLL's averaging time. The static-phase figure is
       stated as a property of 8-bit input.
     - ``make ranging`` (starting carrier phases with and without an
       offset) and the RTL ranging tests at the worst delays.
   * - T12
     - A short slot-end dump entered the loops at full weight, so a 4-sample
       dump at -10 dB moved the loops as hard as a full one.
     - medium
     - Discriminator outputs weighted by sample count over the period, and
       dumps below ``2^(t - min_shift)`` (a quarter period by default) left
       out and counted in ``TRK_STATUS[15:8]``.
     - ``trk_uneven_slots_m10db`` and ``trk_short_left_out``.
   * - T13
     - The frequency indicator averaged the FLL's own steps. At ``T_pull``
       of 256 and ``kf`` of 2 it read 5e-7 cycle per sample while the
       integrator was 1.9e-5 off, so links entered track at the wrong
       frequency and changed state up to about 100 times in 400 slots.
     - high
     - The FLL measures the integrator's error from every pair of full
       dumps of a run, in every state, adding back the phase that the
       lane's carrier words and phase steps advanced beyond the
       integrator. Every integrator step is taken from the indicator
       ``freq`` in the same update, and a live slot moves it once per block
       of pairs.
     - ``trk_eight_links_m10db``, ``trk_two_links_m10db`` and
       ``trk_eight_links_hold100_m10db`` (records equal to the model, state
       changes printed per link); the settings study prints every link's
       state changes.
   * - T14
     - One FLL gain served the handoff pass and the live slots. At ``kf``
       of 2 and ``T_pull`` of 1,024 a slot's three pairs added 3.8e-6 rms
       to the integrator, 0.12 cycle over the gap, and links took up to 338
       slots to reach track.
     - medium
     - The pass keeps ``kf`` per pair. The live FLL steps once per block by
       the block's mean measurement at ``kf_live``, and takes no step at
       all inside the first-dump gate.
     - ``trk_pullin_period_*`` and ``trk_eight_links_pullin_*`` (pull-in
       at live periods of 256 to 4,096 in the slot schedule at -10 dB) and
       ``trk_pullin_steps_*``.
   * - T15
     - The context store had no room for the indicator: eight contexts of
       507 bits took 4,056 of the 4,096 bits that stay out of the RAM
       wrapper.
     - medium
     - The answer fields ``rate`` and ``fcw`` go to the lane and are not
       stored, and the phase-lock filter ``ind`` is gone. A context holds
       466 bits with the indicator, its block count, the gate and the gain
       schedule, 3,728 for eight. The specification lists every field.
     - ``make pnr UNIT=xt_trk_ctx``: the store is laid out in flops with
       no macro.
   * - T16
     - A false lock at a multiple of ``1/(2G)`` was not cleared within the
       lock count, because the indicator takes several slots to grow.
     - high
     - Carrier lock needs the gate, which shuts when ``|freq|`` passes
       ``TRK_FREQ_THR``. The specification states the measured bounds for
       one and two alias spacings (section Slot schedule at the reset
       settings).
     - ``trk_false_lock_one_spacing``, ``trk_false_lock_two_spacings``,
       ``trk_false_lock_one_spacing_m10db``,
       ``trk_false_lock_two_spacings_m10db`` and
       ``trk_freq_step_three_spacings``; ``dv/model/trk_schedule_study.py
       false-lock`` measures the bounds.
   * - T17
     - The handoff pass left a stale indicator. At ``N`` of 1,024 the pass
       left the integrator about 4.6e-5 off while the indicator read near
       zero, and a link left one spacing off read inside the threshold in
       its first slots, so a lock count of three granted a false lock.
     - high
     - The pass context has ``slots`` of 0, so the first live block
       replaces the indicator, which then moves at ``1/slots`` to a floor.
       The gate and carrier lock stay off until ``slots`` reaches
       ``n_min``.
     - ``trk_handoff_alias_n1024_m10db`` (handoffs left zero, one and two
       spacings off at -10 dB, no carrier lock at a wrong alias, the
       indicator printed per slot).
   * - T18
     - The first-dump gate flickered on noise. With the gate at one
       threshold a locked link shut it in 3 to 10 % of slots, and each
       closure restarted the gain schedule and let the FLL step.
     - medium
     - The gate opens at half of ``TRK_FREQ_THR`` and shuts only above it,
       and the indicator's floor gain is 1/15, so its noise is 5.6 standard
       deviations inside the threshold. The schedule and the FLL restart
       only on a closure.
     - ``trk_eight_links_hold100_m10db`` (eight links held for 100 slots
       after track, gate closures and lock losses counted, none allowed);
       the settings study counts them over 128 links.
   * - T19
     - A short slot removed only part of the carried phase. At ``T`` of
       1,024 in a 4,500-sample slot about 0.41 of it was left at the slot
       end, and a slot of two periods never converged.
     - high
     - The answer to a slot's first dump is a carrier phase step of minus
       its phase error, applied by the lane in period 2 or added to the
       written phase when the slot ends first, and the slot's later dumps
       are referred to it.
     - ``trk_eight_links_pullin_256_m10db``,
       ``trk_eight_links_pullin_1024_three_periods_m10db``,
       ``trk_eight_links_pullin_4096_m10db``, ``trk_uneven_slots_m10db``
       and ``trk_eight_links_pullin_256_three_periods_m10db`` (slots just
       over three periods); the unit tests compare every dump's step.
   * - T20
     - At a pull-in period of 256 the indicator, moved per pair, could not
       tell an alias: the gate was shut in about 55 % of slots at the true
       frequency, and a link one spacing off passed in about 12 %.
     - medium
     - The indicator moves once per block by the block's mean measurement,
       so its noise does not depend on the period.
     - ``trk_pullin_period_256`` to ``_4096`` (two links) and
       ``trk_eight_links_pullin_*`` (eight links).
   * - T21
     - A slot shorter than three periods gives no frequency measurement.
       At ``T_pull`` of 4,096 in a 4,500-sample slot no pair forms, and at
       2,048 the only pair comes from two periods on the stored state.
     - medium
     - A period must fit at least three times in its slot, a programming
       rule in the specification with the behaviour of a slot without a
       pair (no indicator move, no FLL step, no carrier lock decision, the
       phase step kept).
     - ``trk_pullin_period_2048`` and ``trk_pullin_period_4096`` (slots of
       three periods or more) and ``trk_slots_without_pair_m10db`` (slots
       of fewer than two full dumps against the stated behaviour).
   * - T22
     - After a false lock the gate reopened on a stale indicator. The
       indicator kept its floor gain of 1/15 when the gate shut, so it
       still held part of the alias that it had left while the FLL stepped
       the integrator back, and it read inside half the threshold with the
       integrator 0.67 spacing off. The first gated slot then pulled
       the integrator onto the alias one spacing from a carrier moved by
       two spacings at -10 dB, and carrier lock followed there. The
       false-lock study caught a wrong alias in 10 of 96 moves of 2 and 3
       spacings.
     - high
     - Every closure of the gate, by the indicator or by a carried phase
       past 3/16 cycle, sets ``slots`` to 0. The next block replaces the
       indicator, and the gate stays shut until ``slots`` reaches
       ``n_min`` again, as after a handoff.
     - ``trk_false_lock_two_spacings_m10db`` and
       ``trk_false_lock_three_spacings_m10db`` (moves up and down at
       -10 dB); ``dv/model/trk_schedule_study.py false-lock`` (16 seeds,
       moves of 1 to 3 spacings in both directions, no carrier lock at a
       wrong alias) and the settings study (pull-in unchanged within 30
       slots).
   * - T23
     - One ``TRK_CN0_THR`` served the pull-in and the tracking period. On
       256-sample pull-in periods noise alone reads -98 on average, so at
       the -96 that a -10 dB signal needs in track, a link whose signal
       vanished in pull-in kept code lock on noise for up to 254 full
       dumps (18 of 512 trials of the model took over 96).
     - medium
     - The pass and pull-in compare ``cn0`` with their own threshold,
       ``TRK_CN0_THR[31:16]`` (reset -88), and track with ``[15:0]``
       (reset -96). A vanished signal loses code lock within 96 full dumps
       on 256-sample pull-in periods.
     - ``trk_pullin_signal_lost_256`` (eight links at -10 dB per sample on
       256-sample pull-in periods, seven lose their signal, each must reach
       state 4 within 96 full dumps of noise) and
       ``python3 dv/model/trk_schedule_study.py pullin-loss``.
   * - T24
     - A slot that ended exactly on a period boundary without ``tlast``
       (ended by ``tuser[3]`` falling or by another link) lost its last
       block, because the lane had handed the last full dump on before it
       saw the end. A source that never sends ``tlast`` on such slots never
       moved the indicator and never reached carrier lock.
     - high
     - The lane follows that dump with an end mark, the same dump with no
       samples and the last flag, which the loop processor takes like a
       left-out last dump without counting it. Every slot end now closes
       the open block, and the lane and loop checkers assert it.
     - ``trk_eight_links_no_tlast_m10db`` (eight links at -10 dB on slots of
       four periods ended by ``tuser[3]``, in track after 8 to 11 slots and
       held for 20, the bound of ``trk_eight_links_m10db``),
       ``trk_slot_end_link_change`` (every dump and end mark against the
       model) and ``trk_live_back_to_back``.
   * - E1
     - The inverse output cannot be packed into the capture as it streams.
       At N = 4,096 the four samples of one capture word leave the engine
       at beats ``j``, ``j + 1,024``, ``j + 2,048`` and ``j + 3,072``, and
       the banks have no write mask.
     - high
     - Each inverse frame is written index-addressed by xt_specwr over its
       own spectrum, and a natural-order pack pass adds the overlaps,
       requantizes and writes the capture through the idle ingress port.
     - ``top_exc_carrier_bin_n1024_k1``, ``top_exc_carrier_half_n1024_k2``,
       ``top_exc_two_carriers_n1024_k4``, ``top_exc_band_n8192_k1``,
       ``top_exc_carrier_half_n8192_k2`` and ``top_exc_carrier_bin_n4096_k4``
       compare the cleaned capture word for word with the bit-exact model.
   * - E2
     - With rectangular frames a carrier halfway between bins leaks into
       bins far from it, so the floor reads high and the leakage stays
       (N = 1,024, 20 dB, thr = 4).
     - medium
     - Three frames per phase at a hop of N with sin^2 windows that sum to
       one, overlap-added after excision, and a minimum ``thr`` of 4.0
       (reason 16).
     - ``make loss`` (excision study on the bit-exact and floating-point
       models: carrier on a bin, halfway between bins, a band of 1 % of the
       sample rate, and no interferer) and ``top_exc_reject_thr``.
   * - E3
     - A budget stop inside excision would visit no cell, and every
       activation would repeat it.
     - high
     - Excision is part of the activation's first cell and the budget is
       checked at cell boundaries only.
     - ``top_exc_budget`` (a budget that ends inside excision, one cell per
       activation until the job ends) and ``top_exc_resume``.
   * - E4
     - Excision is not free in the search-rate figures, about 24,800 cycles
       per activation at N = 4,096, F = 10, K = 1.
     - low
     - The channels are in separate capture banks with an owner each.
       Channel 1 passes to the wipe at ``cap_half`` and the frames 0 of
       every phase, with their scans, run while channel 2 is captured.
       Frames 1 and 2 wait for ``cap_done``. A slot end, abort or memory
       error after ``cap_half`` stops and drains the stage. The search-rate
       target is measured with excision off.
     - ``top_exc_search_rate_nth2_slow``,
       ``top_exc_search_rate_nth4_slow`` (40 MS/s),
       ``top_exc_search_rate_nth2_fast`` and
       ``top_exc_search_rate_nth4_fast`` (one sample per cycle) check the
       cycles added after the capture end against the bound of the
       remaining frames and passes.
       ``top_exc_abort_capture``, ``top_exc_memerr_capture``,
       ``top_exc_slot_end`` and the ``top_exc_slow_*`` interruption tests
       abort, reset, force a memory error or end the slot 0 to 300 samples
       after ``cap_half`` at 40 MS/s, and ``top_exc_slow_clean_*`` compare
       the cleaned capture at that rate word for word. The ``seq_banks``
       and ``seq_excise`` proofs cover the two capture owners and the frame
       order.
   * - E5
     - Each block requantized with its own shift skews fusion and
       refinement (K = 2, N = 1,024, phase 1 at twice the scale of phase 0).
     - high
     - Every scan ends before the first inverse frame, one output exponent
       is set for the activation from the largest floor power, and its
       shift is reported in ``RES_EXCISE`` and the record.
     - ``top_exc_boundary_k2`` and ``top_exc_boundary_k4`` (frames on both
       sides of a scale step, refinement within 1/4 chip, shift checked),
       ``top_exc_scale_low`` and ``top_exc_scale_high`` (shift 0 and 15).
   * - F1
     - A folded job with the Doppler step of P = 1 (N = 4,096, K = 1,
       P = 2): the fused peak adds 8,192 consecutive samples, the worst
       residual of 1/16,384 cycle per sample turns half a cycle over them,
       and the bin edge costs 3.9 dB instead of 0.9 dB, so folding gains
       nothing at the edge.
     - medium
     - The coherent length is ``P*N*K``, so the specification asks for a
       Doppler step of at most ``1/(2*P*N*K)`` (P times as many bins) and
       gives the loss against the step and the Doppler rate.
     - ``make loss`` (``fold_study.py loss``) at P = 1, 2 and 4 with the
       residual at the bin edge and the bin centre, bit-exact against
       floating point, and ``fold_study.py doppler`` (step of P = 1 at
       P = 2: no better than P = 1), both in ``doc/folding.rst``.
   * - F2
     - Overlapping windows correlate a channel's two peaks N apart. With
       noise only (N = 4,096) a channel's peaks fall exactly N apart in a
       few percent of frames at P = 2 and 4, and at Nth = 2, P = 4, F = 10
       several noise cells per bin become candidates.
     - medium
     - At P above 1 a channel's two peaks N apart count as one member, so
       agreement at offset N counts only across channels. Only Nth of 1
       and 2 is accepted (reason 18). The false-alarm rate per cell for each
       Nth and P is given in ``doc/folding.rst``.
     - ``fold_study.py falsealarm`` (bit-exact, noise only, checks the
       page's table), ``verify_p2_decide_groups`` and ``verify_p4_decide_groups``,
       ``top_job_reject`` (reasons 17 to 20 and 7 at P above 1).
   * - F3
     - The cost per step changes with P. N = 4,096, F = 10, K = 1, P = 4:
       coverage 2N gives S = 16 and the replica cannot be kept, so a bin
       takes 229,376 cycles. At P = 2 with the phase-strided spectra map
       only 4 replica slots are left for S = 6, 90,112 cycles instead of
       65,536.
     - low
     - At P above 1 the spectra are packed from bank 2 at a stride of
       ``max(N, 4096)`` words, so the replica is kept wherever S fits
       (8 slots at P = 2, N = 4,096). P = 1 keeps its map. A bin takes
       ``(2*K*P + 2*S)*N`` cycles with the replica kept and
       ``(2*K*P + 3*S)*N`` without.
     - ``top_fold_rate_p1``, ``top_fold_rate_p2`` and ``top_fold_rate_p4``
       (cycles and chips per bin printed and checked against the formula),
       ``seq_rate_p2`` and ``seq_rate_p4``, the ``seq_banks`` proof over the
       packed map.
   * - F4
     - A data transition cancels a channel's fold. P = 2, N = 4,096,
       d = N/2, sign change at channel-1 sample N + d: the fused peak at d
       is N - N = 0 and the one at d + N is 2(2d - N) = 0, so channel 1
       shows nothing and the cell is missed.
     - medium
     - Folding at P above 1 is specified for spans of ``2*(P+1)*N*K``
       samples without a data transition (a pilot, or data removed before
       the block), and the documents state it as a limit.
     - ``top_fold_data_flip_p2`` (the stated outcome, not found) and
       ``top_fold_data_flip_p1`` (still detected), ``fold_study.py
       transition``.
