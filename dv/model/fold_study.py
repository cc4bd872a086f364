#!/usr/bin/env python3
"""Input folding studies on the acquisition models"""
import argparse
import math
import multiprocessing
import sys
import time

import numpy as np

import xt_float as xf
import xt_model as xm
from loss_study import REQUANT, SCALE, crossing
from xt_code import CodeConfig, code_signs
from xt_ingress import requantize
from xt_signal import SignalConfig, generate

LOG2N = 12
FOLDS = 10
EXCL_SHIFT = 6
# Float model's SNR at Pd 0.9, Nth 2, N 4,096, K 1, F 10, bin centre (200 trials per point)
PD_POINT = {1: -15.5, 2: -17.5, 4: -20.0}


# Floating-point search at fold factor P

def float_fold_cell(x, code, base, n, folds, k, fold, excl):
    """Fused correlation and the four kept peaks of one cell on a wiped capture."""
    y = xf.correlate(xf.split_blocks(x, n, k, fold), xf.replica_spectrum(code, base, n, folds))
    peaks = []
    for c in range(2):
        result, _ = xm.peak_search_float(np.abs(y[c]) ** 2, excl)
        for pos, val in result:
            peaks.append((c, pos, val, True))
    return y, peaks


def float_groups(peaks, n, k, folds, fold, nth):
    return xm.cell_groups(peaks, [0, 0], n, k, folds, nth, strength=lambda q: q[2], p=fold)


def phase_error(phase, true_phase, length, drift=0.0):
    """Chips from a phase to the code phase at the capture start, or to the span the code moves over."""
    error = ((phase - true_phase + length // 2) % length) - length // 2
    low, high = min(0.0, drift), max(0.0, drift)
    return max(low - error, error - high, 0.0)


def float_fold_detect(x, code, base, n, folds, k, fold, excl, nth, true_phase, drift=0.0):
    """Float cell decision: the first verified group's best candidate lies within a chip of the truth."""
    _, peaks = float_fold_cell(x, code, base, n, folds, k, fold, excl)
    groups, _ = float_groups(peaks, n, k, folds, fold, nth)
    for group in groups:
        candidates = []
        for j in range(group["lo"], group["hi"] + 1):
            phase = (base + j * n - group["d"]) % code.length
            candidates.append((xf.td_metric(x, code, phase, n, k, 0, fold), phase))
        _, phase = max(candidates)
        return phase_error(phase, true_phase, code.length, drift) <= 1
    return False


def fold_signal(code, k, snr_db, code_phase, count, rng, fcw=0.0, rate=0.0, epsilon=0.0, carrier_phase=0.0,
                flips=(), noise=True):
    """Complex received signal with carrier offset, Doppler rate, code Doppler and data transitions."""
    t = np.arange(count, dtype=np.float64)
    chips = np.floor(code_phase + t * (1.0 + epsilon) / k).astype(np.int64)
    signal = code_signs(code)[np.mod(chips, code.length)].astype(np.float64)
    for flip in flips:
        signal[t >= flip] *= -1.0
    carrier = np.exp(1j * (2 * np.pi * (fcw * t + 0.5 * rate * t * t) + carrier_phase))
    total = 2.0 * SCALE ** 2
    snr = 10.0 ** (snr_db / 10.0)
    if not noise:
        return SCALE * signal * carrier
    amp = np.sqrt(total * snr / (1.0 + snr))
    sigma = np.sqrt(total / (1.0 + snr))
    return amp * signal * carrier + (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma / np.sqrt(2)


def fold_count(fold, n, k):
    return xf.capture_length(n, k, fold)


def pick_phase(rng, code, folds, fold, n, lag=None):
    """Replica base and a true code phase inside the cell's coverage (F - 2P segments), at a random lag
    unless one is given."""
    base = int(rng.integers(0, code.length))
    segment = int(rng.integers(0, folds - 2 * fold))
    if lag is None:
        lag = int(rng.integers(0, n))
    return base, (base + segment * n - lag) % code.length


# Doppler step and rate (float model, noise-free)

def peak_power(x, code, base, n, folds, k, fold):
    """Largest fused power of each channel."""
    y = xf.correlate(xf.split_blocks(x, n, k, fold), xf.replica_spectrum(code, base, n, folds))
    return (np.abs(y) ** 2).max(axis=1)


def clean_peak_loss(fold, n, k, fcw, rate=0.0, epsilon=0.0, draws=8, seed=7):
    """Mean loss in dB of the fused peak power against the same signal at no offset, over random phases."""
    code = CodeConfig()
    ratios = []
    rng = np.random.default_rng(seed)
    for _ in range(draws):
        base, true_phase = pick_phase(rng, code, FOLDS, fold, n)
        carrier = float(rng.uniform(0, 2 * np.pi))
        count = fold_count(fold, n, k)
        ref = fold_signal(code, k, 0.0, true_phase, count, rng, carrier_phase=carrier, noise=False)
        sig = fold_signal(code, k, 0.0, true_phase, count, rng, fcw=fcw, rate=rate, epsilon=epsilon,
                          carrier_phase=carrier, noise=False)
        ratios.append(peak_power(sig, code, base, n, FOLDS, k, fold).sum()
                      / peak_power(ref, code, base, n, FOLDS, k, fold).sum())
    return -10.0 * math.log10(float(np.mean(ratios)))


def float_trial(arguments):
    """One seeded float-model cell at Nth = 2: (key, snr, detected)."""
    key, snr_db, seed, fold, log2n, log2k, fcw, rate, epsilon, flips, lag = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    base, true_phase = pick_phase(rng, code, FOLDS, fold, n, lag)
    x = fold_signal(code, k, snr_db, true_phase, fold_count(fold, n, k), rng, fcw=fcw, rate=rate,
                    epsilon=epsilon, carrier_phase=float(rng.uniform(0, 2 * np.pi)), flips=flips)
    drift = fold_count(fold, n, k) * epsilon / k
    return key, snr_db, float_fold_detect(x, code, base, n, FOLDS, k, fold, n >> EXCL_SHIFT, 2, true_phase, drift)


def float_curves(cases, snrs, trials, processes, label):
    """Pd at each SNR of each case {key: (fold, log2n, log2k, fcw, rate, epsilon, flips, lag)}; returns the
    SNRs at Pd 0.9."""
    jobs = [(key, s, 1000003 * c + 1000 * i + t) + tuple(case)
            for c, (key, case) in enumerate(cases.items()) for i, s in enumerate(snrs[key])
            for t in range(trials)]
    hits = {(key, s): 0 for key in cases for s in snrs[key]}
    start = time.time()
    with multiprocessing.Pool(processes) as pool:
        for count, (key, snr, ok) in enumerate(pool.imap_unordered(float_trial, jobs, chunksize=4), 1):
            hits[(key, snr)] += ok
            if count % max(1, len(jobs) // 10) == 0:
                print("  %s: %d of %d trials, %.0f s" % (label, count, len(jobs), time.time() - start), flush=True)
    out = {}
    for key in cases:
        pd = [hits[(key, s)] / trials for s in snrs[key]]
        print("  %s: " % key + ", ".join("%.1f dB %.3f" % (s, p) for s, p in zip(snrs[key], pd)), flush=True)
        out[key] = crossing(snrs[key], pd)
    return out


def snr_range(low, high, step):
    return [float(s) for s in np.arange(low, high + 1e-9, step)]


def text_db(value):
    return "%.2f dB" % value if value is not None else "not reached"


def run_doppler(options):
    n, k = 1 << options.log2n, 1 << options.log2k
    print("Doppler study (float model): N %d K %d F %d, fused peak power against no offset, mean of %d draws" % (
        n, k, FOLDS, options.draws), flush=True)
    print("  the residual is the signal's offset from the bin at the middle of the capture")
    print("  P  step                  residual   rate (cycles/sample^2)  drift over capture  peak loss")
    for fold in options.folds:
        rule = 1.0 / (2 * fold * n * k)
        count = fold_count(fold, n, k)
        rows = [("1/(2PNK)", rule, 0.0, 0.0), ("1/(2PNK)", rule, rule / 2, 0.0)]
        if fold > 1:
            rows.append(("1/(2NK)", 1.0 / (2 * n * k), 1.0 / (4 * n * k), 0.0))
        for rate in options.rates:
            rows.append(("1/(2PNK)", rule, 0.0, rate))
            rows.append(("1/(2PNK)", rule, rule / 2, rate))
        for name, step, residual, rate in rows:
            # Put the residual at the middle of the capture
            loss = clean_peak_loss(fold, n, k, residual - rate * (count - 1) / 2, rate, draws=options.draws)
            print("  %d  %-8s %.3e  %-6s     %.1e                %5.2f steps         %5.2f dB" % (
                fold, name, step, "centre" if residual == 0.0 else "edge", rate, rate * count / step, loss),
                flush=True)
    if options.trials == 0:
        return 0
    print("Pd-based check (float model, Nth 2, %d trials per point): edge of the rule's step against the edge "
          "of the step of P = 1" % options.trials, flush=True)
    cases = {}
    snrs = {}
    for fold in options.folds:
        if fold == 1:
            continue
        centre = -18.0 - 3.0 * math.log2(fold) + 3.0
        cases["P %d rule edge" % fold] = (fold, options.log2n, options.log2k, 1.0 / (4 * fold * n * k), 0.0, 0.0, (), None)
        snrs["P %d rule edge" % fold] = snr_range(centre - 3.0, centre + 3.0, 1.0)
        cases["P %d P=1 step edge" % fold] = (fold, options.log2n, options.log2k, 1.0 / (4 * n * k), 0.0, 0.0, (), None)
        snrs["P %d P=1 step edge" % fold] = snr_range(centre - 2.0, centre + 8.0 if fold == 4 else centre + 5.0, 1.0)
    at = float_curves(cases, snrs, options.trials, options.processes, "doppler")
    for key in cases:
        print("  %s: Pd 0.9 at %s" % (key, text_db(at[key])))
    return 0


# Code Doppler over the longer capture (float model)

def clean_detect(fold, n, k, nth, epsilon=0.0, flips=(), segment=1, lag=None, seed=11):
    """Noise-free cell: per-channel peak positions and magnitudes, and the Nth decision."""
    code = CodeConfig()
    rng = np.random.default_rng(seed)
    base = int(rng.integers(0, code.length))
    lag = n // 3 if lag is None else lag
    true_phase = (base + segment * n - lag) % code.length
    x = fold_signal(code, k, 0.0, true_phase, fold_count(fold, n, k), rng, epsilon=epsilon, flips=flips,
                    noise=False)
    y, peaks = float_fold_cell(x, code, base, n, FOLDS, k, fold, n >> EXCL_SHIFT)
    groups, _ = float_groups(peaks, n, k, FOLDS, fold, nth)
    detected = None
    if groups:
        group = groups[0]
        candidates = []
        for j in range(group["lo"], group["hi"] + 1):
            phase = (base + j * n - group["d"]) % code.length
            candidates.append((xf.td_metric(x, code, phase, n, k, 0, fold), phase))
        detected = phase_error(max(candidates)[1], true_phase, code.length, fold_count(fold, n, k) * epsilon / k)
    return y, peaks, detected


def outcome(error):
    if error is None:
        return "no candidate"
    return "detected" if error <= 1 else "candidate, winner %.1f chips off" % error


def run_code_doppler(options):
    n, k = 1 << options.log2n, 1 << options.log2k
    epsilon = options.epsilon
    print("code Doppler study (float model): N %d K %d F %d, epsilon %.3e, no compensation" % (n, k, FOLDS, epsilon),
          flush=True)
    cases = {}
    for fold in options.folds:
        drift = (fold + 1) * n * k * epsilon
        loss = clean_peak_loss(fold, n, k, 0.0, epsilon=epsilon, draws=options.draws)
        _, peaks, error2 = clean_detect(fold, n, k, 2, epsilon=epsilon)
        _, _, error1 = clean_detect(fold, n, k, 1, epsilon=epsilon)
        strongest = [max((p for p in peaks if p[0] == c), key=lambda p: p[2]) for c in range(2)]
        apart = (strongest[1][1] - strongest[0][1]) % n
        apart = min(apart, n - apart)
        print("  P %d: code moves %.2f samples over a channel; fused peak loss %.2f dB; strongest peaks of the two "
              "channels %d chips apart (mod N); noise-free cell at Nth 2: %s, at Nth 1: %s" % (
                  fold, drift, loss, apart, outcome(error2), outcome(error1)), flush=True)
        for eps in (0.0, epsilon):
            cases["P %d epsilon %.3e" % (fold, eps)] = (fold, options.log2n, options.log2k, 0.0, 0.0, eps, (), None)
    if options.trials == 0:
        return 0
    print("Pd at Nth 2 with noise (float model, %d trials at each SNR)" % options.trials, flush=True)
    snrs = {key: [s + PD_POINT[case[0]] for s in options.snrs] for key, case in cases.items()}
    float_curves(cases, snrs, options.trials, options.processes, "code Doppler")
    return 0


# Data transition inside the folded span (float model)

def run_transition(options):
    n, k = 1 << options.log2n, 1 << options.log2k
    lag = n // 2
    flip = (n + lag) * k
    print("data transition study (float model): N %d K %d F %d, code lag d = N/2, sign change at channel 1 "
          "sample %d (N + d)" % (n, k, FOLDS, flip), flush=True)
    cases = {}
    for fold in options.folds:
        y_ref, _, _ = clean_detect(fold, n, k, 2, lag=lag)
        y, _, error2 = clean_detect(fold, n, k, 2, flips=(flip,), lag=lag)
        _, _, error1 = clean_detect(fold, n, k, 1, flips=(flip,), lag=lag)
        ref = np.abs(y_ref[0]).max()
        print("  P %d noise-free: channel 1 |y| at d %.3f, at d + N %.3f, channel 2 at d %.3f (of channel 1's "
              "peak without the transition); cell at Nth 2: %s, at Nth 1: %s" % (
                  fold, abs(y[0][lag]) / ref, abs(y[0][lag + n]) / ref, abs(y[1][lag]) / ref,
                  outcome(error2), outcome(error1)), flush=True)
        cases["P %d no transition" % fold] = (fold, options.log2n, options.log2k, 0.0, 0.0, 0.0, (), lag)
        cases["P %d transition at N + d" % fold] = (fold, options.log2n, options.log2k, 0.0, 0.0, 0.0, (flip,), lag)
    if options.trials == 0:
        return 0
    print("Pd at Nth 2 with noise, lag N/2 (float model, %d trials at each SNR)" % options.trials, flush=True)
    snrs = {key: [s + PD_POINT[case[0]] for s in options.snrs] for key, case in cases.items()}
    float_curves(cases, snrs, options.trials, options.processes, "transition")
    return 0


# Implementation loss at fold factor P (bit-exact against float)

def fold_job(log2n, log2k, fold, nth, peak_thr=0):
    n = 1 << log2n
    cover = (FOLDS - 2 * fold) * n
    return {"log2n": log2n, "folds": FOLDS, "log2k": log2k, "log2p": fold.bit_length() - 1, "nth": nth,
            "excl": n >> EXCL_SHIFT, "peak_thr": peak_thr, "conf_thr": 0, "step_fcw": 0, "step": cover,
            "span": cover, "ref_time": 0, "win_start": 0, "center_fcw": 0, "bins": 1}


def exact_fold_detect(qi, qq, code, job, base, true_phase):
    """Bit-exact cell decision: the first verified group's best candidate lies within a chip of the truth."""
    n, k, fold = 1 << job["log2n"], 1 << job["log2k"], xm.fold_factor(job)
    acq = xm.Acquisition(job, code, qi, qq)
    peaks, exps = acq.cell(acq.spectra(0), base)
    groups, _ = xm.cell_groups(peaks, exps, n, k, job["folds"], job["nth"], p=fold)
    if not groups:
        return False
    di, dq = xm.wipe_stream(qi, qq, 0, n, k, fold)
    group = groups[0]
    candidates = []
    for j in range(group["lo"], group["hi"] + 1):
        phase = (base + j * n - group["d"]) % code.length
        candidates.append((xm.correlate(di, dq, code, phase, 0, n, k, fold), -j, phase))
    _, _, phase = max(candidates)
    return phase_error(phase, true_phase, code.length) <= 1


def loss_trial(arguments):
    """One seeded cell of both models at Nth 2 with the signal a residual off the bin: (key, snr, exact, float)."""
    key, snr_db, seed, fold, residual, log2n, log2k = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    job = fold_job(log2n, log2k, fold, 2)
    base, true_phase = pick_phase(rng, code, FOLDS, fold, n)
    sig = SignalConfig(code, k, snr_db, true_phase, residual, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed,
                       integrate=False)
    x, i8, q8 = generate(sig, fold_count(fold, n, k))
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    exact = exact_fold_detect(qi, qq, code, job, base, true_phase)
    floating = float_fold_detect(x, code, base, n, FOLDS, k, fold, job["excl"], 2, true_phase)
    return key, snr_db, exact, floating


def run_loss(options):
    n, k = 1 << options.log2n, 1 << options.log2k
    cases = {}
    for fold in options.folds:
        # The step of the rule, 1/(2PNK), puts the bin edge 1/(4PNK) from the centre
        for where, residual in (("centre", 0.0), ("edge", 1.0 / (4 * fold * n * k))):
            low = PD_POINT[fold] - options.below
            cases[(fold, where)] = (residual, snr_range(low, low + options.span, options.step))
    jobs = [((fold, where), s, 10000000 * fold + 1000000 * (where == "edge") + 1000 * i + t + options.first_seed,
             fold, residual, options.log2n, options.log2k)
            for (fold, where), (residual, snrs) in cases.items() for i, s in enumerate(snrs)
            for t in range(options.trials)]
    print("fold loss study: N %d K %d F %d Nth 2, whole-chip delays, P %s, step 1/(2PNK), residual at the bin "
          "centre and edge, %d seeded trials at each SNR point, %d processes" % (
              n, k, FOLDS, ", ".join(str(f) for f in options.folds), options.trials, options.processes), flush=True)
    start = time.time()
    hits = {(key, s): [0, 0] for key, (_, snrs) in cases.items() for s in snrs}
    with multiprocessing.Pool(options.processes) as pool:
        for count, (key, snr, exact, floating) in enumerate(pool.imap_unordered(loss_trial, jobs, chunksize=4), 1):
            hits[(key, snr)][0] += exact
            hits[(key, snr)][1] += floating
            if count % max(1, len(jobs) // 40) == 0:
                print("  %d of %d trials, %.0f s" % (count, len(jobs), time.time() - start), flush=True)
    failed = False
    at = {}
    for key, (residual, snrs) in cases.items():
        pd_exact = [hits[(key, s)][0] / options.trials for s in snrs]
        pd_float = [hits[(key, s)][1] / options.trials for s in snrs]
        print("P %d, residual %.3e cycles per sample (bin %s)" % (key[0], residual, key[1]))
        print("  SNR dB   Pd bit-exact   Pd float")
        for s, a, b in zip(snrs, pd_exact, pd_float):
            print("  %6.1f   %12.3f   %8.3f" % (s, a, b))
        at[key] = (crossing(snrs, pd_exact), crossing(snrs, pd_float))
        if None in at[key]:
            print("  Pd 0.9 not bracketed; widen the SNR range")
            failed = True
    print("summary (Pd 0.9, Nth 2, N %d K %d F %d, %d trials per point):" % (n, k, FOLDS, options.trials))
    print("  P  bin     bit-exact   float       loss     target 0.5 dB  gain over P = 1 (bit-exact, float)")
    for (fold, where), (exact, floating) in at.items():
        if exact is None or floating is None:
            print("  %d  %-6s  %s  %s" % (fold, where, text_db(exact), text_db(floating)))
            continue
        loss = exact - floating
        failed |= loss > 0.5
        gain = ""
        ref = at.get((1, where))
        if fold != 1 and ref is not None and None not in ref:
            gain = "%.2f dB, %.2f dB" % (ref[0] - exact, ref[1] - floating)
        print("  %d  %-6s  %6.2f dB  %6.2f dB   %5.2f dB  %-13s  %s" % (
            fold, where, exact, floating, loss, "met" if loss <= 0.5 else "MISSED", gain), flush=True)
    return 1 if failed else 0


# False alarms on noise alone (bit-exact)

FA_THRESHOLDS = (0x0000, 0x0A00, 0x0C00, 0x1000)


def false_alarm_trial(arguments):
    """One noise-only cell at each threshold: candidate flags per (T, Nth) with and without the fold's member
    rule, and whether each channel's two peaks lie N apart."""
    seed, fold, log2n, log2k = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    count = fold_count(fold, n, k)
    i8 = np.clip(np.round(rng.standard_normal(count) * SCALE), -128, 127)
    q8 = np.clip(np.round(rng.standard_normal(count) * SCALE), -128, 127)
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    job = fold_job(log2n, log2k, fold, 2)
    acq = xm.Acquisition(job, code, qi, qq)
    spectra = acq.spectra(int(rng.integers(0, 1 << 32)))
    base = int(rng.integers(0, code.length))
    out = {}
    pairs = 0
    for threshold in FA_THRESHOLDS:
        job["peak_thr"] = threshold
        peaks, exps = acq.cell(spectra, base)
        for nth in (1, 2):
            if nth == 1 and threshold == 0:
                continue
            groups, _ = xm.cell_groups(peaks, exps, n, k, FOLDS, nth, p=fold)
            plain, _ = xm.cell_groups(peaks, exps, n, k, FOLDS, nth, p=1)
            out[(threshold, nth)] = (bool(groups), bool(plain))
        if threshold == 0:
            for c in range(2):
                a, b = (p[1] for p in peaks if p[0] == c)
                t = (a - b) % n
                pairs += min(t, n - t) <= 1
    return fold, out, pairs


def wilson(hits, total, z):
    """Wilson score interval of a proportion."""
    if total == 0:
        return 0.0, 1.0
    share = hits / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    # Pin the ends, which rounding would move off 0 and 1
    low = 0.0 if hits == 0 else max(0.0, centre - half)
    high = 1.0 if hits == total else min(1.0, centre + half)
    return low, high


def spec_false_alarms(path):
    """False-alarm figures of the specification: {(P, Nth, T): percent} from its table."""
    figures = {}
    with open(path) as handle:
        text = handle.read()
    if "\nFalse alarms\n" not in text:
        raise SystemExit("%s has no section False alarms" % path)
    lines = text.split("\nFalse alarms\n", 1)[1].splitlines()[1:]
    cells = []
    for line in lines:
        text = line.strip()
        # Stop at the next section
        if text and set(text) == {"-"}:
            break
        if text.startswith("* - "):
            cells = [text[4:]]
        elif text.startswith("- ") and cells:
            cells.append(text[2:])
            if len(cells) == 4:
                try:
                    figures[(int(cells[0]), int(cells[1]), int(cells[2].strip("`"), 16))] = float(cells[3].split()[0])
                except ValueError:
                    pass
    return figures


def run_false_alarm(options):
    n, k = 1 << options.log2n, 1 << options.log2k
    jobs = [(options.first_seed + 1000000 * fold + t, fold, options.log2n, options.log2k)
            for fold in options.folds for t in range(options.trials)]
    print("false-alarm study (bit-exact, noise only): N %d K %d F %d, %d cells at each P, REQUANT %d, peak "
          "thresholds %s, %d processes" % (n, k, FOLDS, options.trials, REQUANT,
                                             ", ".join("0x%04x" % t for t in FA_THRESHOLDS), options.processes),
          flush=True)
    start = time.time()
    hits = {}
    pairs = dict.fromkeys(options.folds, 0)
    with multiprocessing.Pool(options.processes) as pool:
        for count, (fold, out, pair) in enumerate(pool.imap_unordered(false_alarm_trial, jobs, chunksize=4), 1):
            pairs[fold] += pair
            for key, (rule, plain) in out.items():
                entry = hits.setdefault((fold,) + key, [0, 0])
                entry[0] += rule
                entry[1] += plain
            if count % max(1, len(jobs) // 20) == 0:
                print("  %d of %d cells, %.0f s" % (count, len(jobs), time.time() - start), flush=True)
    figures = spec_false_alarms(options.spec) if options.spec else {}
    total = options.trials
    failed = False
    print("channel frames whose two peaks lie N apart (F2): " + ", ".join(
        "P %d %.2f %%" % (fold, 100.0 * pairs[fold] / (2 * total)) for fold in options.folds))
    print("candidate cells per cell (a verified group before the time-domain check), 95 % interval; "
          "specification at 99 %")
    print("  P  Nth  T       rate      95 % interval       without the member rule  specification")
    for (fold, threshold, nth), (rule, plain) in sorted(hits.items(), key=lambda item: (item[0][0], item[0][2],
                                                                                           item[0][1])):
        low, high = wilson(rule, total, 1.96)
        line = "  %d  %d    0x%04x  %6.2f %%  %6.2f to %6.2f %%   %6.2f %%" % (
            fold, nth, threshold, 100.0 * rule / total, 100.0 * low, 100.0 * high, 100.0 * plain / total)
        figure = figures.get((fold, nth, threshold))
        if figures:
            if figure is None:
                line += "                 missing"
                failed = True
            else:
                low99, high99 = wilson(rule, total, 2.576)
                agree = 100.0 * low99 <= figure <= 100.0 * high99
                failed |= not agree
                line += "                 %.2f %% %s" % (figure, "agrees" if agree else "DISAGREES")
        print(line, flush=True)
    if options.spec:
        print("specification figures: %s" % ("every figure agrees" if not failed else "MISMATCH"))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("study", choices=["loss", "falsealarm", "doppler", "codedoppler", "transition"])
    parser.add_argument("--log2n", type=int, default=LOG2N)
    parser.add_argument("--log2k", type=int, default=0)
    parser.add_argument("--folds", type=int, nargs="+", default=[1, 2, 4], help="fold factors P")
    parser.add_argument("--rates", type=float, nargs="+", default=[2.5e-10, 1e-9, 4e-9],
                        help="Doppler rates in cycles per sample per sample")
    parser.add_argument("--draws", type=int, default=16)
    parser.add_argument("--trials", type=int, default=0)
    parser.add_argument("--epsilon", type=float, default=2.0 ** -12, help="code Doppler, fractional")
    parser.add_argument("--snrs", type=float, nargs="+", default=[0.0, 3.0],
                        help="SNR points of the Pd runs, dB above the float model's Pd 0.9 at each P")
    parser.add_argument("--below", type=float, default=3.0, help="loss study: first SNR, dB below PD_POINT")
    parser.add_argument("--span", type=float, default=6.0, help="loss study: SNR span in dB")
    parser.add_argument("--step", type=float, default=0.5, help="loss study: SNR step in dB")
    parser.add_argument("--first-seed", type=int, default=0)
    parser.add_argument("--spec", default="", help="false-alarm study: the specification page with the figures")
    parser.add_argument("--processes", type=int, default=4)
    options = parser.parse_args()
    studies = {"loss": run_loss, "falsealarm": run_false_alarm, "doppler": run_doppler, "codedoppler": run_code_doppler, "transition": run_transition}
    return studies[options.study](options)


if __name__ == "__main__":
    sys.exit(main())
