#!/usr/bin/env python3
"""Implementation loss study and parameter sweep on the acquisition models"""
import argparse
import functools
import multiprocessing
import sys
import time

import galois
import numpy as np

import xt_float as xf
import xt_model as xm
from xt_code import CodeConfig, code_chips, lfsr_sequence
from xt_ingress import requantize
from xt_signal import SignalConfig, generate

REQUANT = 3
SCALE = 24.0


def noise_metric(di, dq, n, k):
    """Expected time-domain metric at a wrong phase."""
    sigma = float(np.sqrt(np.mean(di.astype(float) ** 2 + dq.astype(float) ** 2) / 2.0))
    return 5.0 * np.sqrt(n * k) * sigma


def float_cell_detect(x, code, base, n, folds, k, excl, nth, true_phase):
    """Float model of one cell: peaks with the block exclusion, agreement and segment post-process."""
    y = xf.correlate(xf.split_blocks(x, n, k), xf.replica_spectrum(code, base, n, folds))
    peaks = []
    for c in range(2):
        power = np.abs(y[c]) ** 2
        result, _ = xm.peak_search_float(power, excl)
        for pos, val in result:
            peaks.append((c, pos, val, True))
    groups, _ = xm.cell_groups(peaks, [0, 0], n, k, folds, nth, strength=lambda p: p[2])
    for group in groups:
        candidates = []
        for j in range(group["lo"], group["hi"] + 1):
            phase = (base + j * n - group["d"]) % code.length
            candidates.append((xf.td_metric(x, code, phase, n, k), phase))
        metric, phase = max(candidates)
        return abs(((phase - true_phase + code.length // 2) % code.length) - code.length // 2) <= 1
    return False


def exact_cell_detect(qi, qq, code, job, base, true_phase):
    n, k = 1 << job["log2n"], 1 << job["log2k"]
    acq = xm.Acquisition(job, code, qi, qq)
    spectra = acq.spectra(0)
    peaks, exps = acq.cell(spectra, base)
    groups, cell_ns = xm.cell_groups(peaks, exps, n, k, job["folds"], job["nth"])
    if not groups:
        return False
    di, dq = xm.wipe_stream(qi, qq, 0, n, k)
    group = groups[0]
    candidates = []
    for j in range(group["lo"], group["hi"] + 1):
        phase = (base + j * n - group["d"]) % code.length
        candidates.append((xm.correlate(di, dq, code, phase, 0, n, k), -j, phase))
    _, _, phase = max(candidates)
    return abs(((phase - true_phase + code.length // 2) % code.length) - code.length // 2) <= 1


def loss_trial(arguments):
    snr_db, seed, log2n, folds, fractional, log2k = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    job = {"log2n": log2n, "folds": folds, "log2k": log2k, "nth": 2, "excl": n // 64, "peak_thr": 0, "conf_thr": 0,
           "step_fcw": 0, "step": (folds - 2) * n, "span": (folds - 2) * n, "ref_time": 0, "win_start": 0,
           "center_fcw": 0, "bins": 1}
    base = int(rng.integers(0, code.length))
    true_phase = (base + int(rng.integers(0, folds - 2)) * n - int(rng.integers(0, n))) % code.length
    if fractional:
        true_phase += float(rng.uniform(0, 1))
    sig = SignalConfig(code, k, snr_db, true_phase, 0.0, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed,
                       integrate=fractional)
    x, i8, q8 = generate(sig, 4 * n * k)
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    exact = exact_cell_detect(qi, qq, code, job, base, true_phase)
    floating = float_cell_detect(x, code, base, n, folds, k, job["excl"], 2, true_phase)
    return snr_db, exact, floating


INTERFERERS = ("none", "carrier_bin", "carrier_half", "band")
CURVES = ("exact_exc", "exact_off", "float_exc", "float_exc_capture", "float_off")


def interferer(kind, count, n, k, power, rng):
    """Complex interferer of the given power: a carrier on a frame bin, halfway between bins, or a band
    of 1 % of the sample rate."""
    t = np.arange(count)
    if kind == "none" or power == 0.0:
        return np.zeros(count, dtype=np.complex128)
    if kind in ("carrier_bin", "carrier_half"):
        # Bins of the 2N-point frames of one phase are 1 / (2*N*K) cycles per sample apart
        position = int(rng.integers(8, 2 * n - 8)) + (0.5 if kind == "carrier_half" else 0.0)
        cycles = position / (2.0 * n * k)
        return np.sqrt(power) * np.exp(1j * (2 * np.pi * cycles * t + float(rng.uniform(0, 2 * np.pi))))
    # Band: white noise limited to 1 % of the sample rate around a random centre
    spectrum = np.fft.fft(rng.standard_normal(count) + 1j * rng.standard_normal(count))
    freq = np.fft.fftfreq(count)
    centre = float(rng.uniform(-0.45, 0.45))
    spectrum[np.abs(((freq - centre + 0.5) % 1.0) - 0.5) > 0.005] = 0.0
    band = np.fft.ifft(spectrum)
    return band * np.sqrt(power / np.mean(np.abs(band) ** 2))


def exact_detect(acq, code, job, base, true_phase):
    """Cell detection of the bit-exact model on the capture the acquisition holds (cleaned or not)."""
    n, k = 1 << job["log2n"], 1 << job["log2k"]
    peaks, exps = acq.cell(acq.spectra(0), base)
    groups, _ = xm.cell_groups(peaks, exps, n, k, job["folds"], job["nth"])
    if not groups:
        return False
    di, dq = xm.wipe_stream(acq.qi, acq.qq, 0, n, k)
    group = groups[0]
    candidates = []
    for j in range(group["lo"], group["hi"] + 1):
        phase = (base + j * n - group["d"]) % code.length
        candidates.append((xm.correlate(di, dq, code, phase, 0, n, k), -j, phase))
    _, _, phase = max(candidates)
    return abs(((phase - true_phase + code.length // 2) % code.length) - code.length // 2) <= 1


def excision_trial(arguments):
    """One seeded trial of an interferer case: detection of every curve of CURVES."""
    snr_db, seed, log2n, folds, log2k, kind, thr, requant, level_db = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    job = {"log2n": log2n, "folds": folds, "log2k": log2k, "nth": 2, "excl": n // 64, "peak_thr": 0, "conf_thr": 0,
           "step_fcw": 0, "step": (folds - 2) * n, "span": (folds - 2) * n, "ref_time": 0, "win_start": 0,
           "center_fcw": 0, "bins": 1}
    base = int(rng.integers(0, code.length))
    true_phase = (base + int(rng.integers(0, folds - 2)) * n - int(rng.integers(0, n))) % code.length
    sig = SignalConfig(code, k, snr_db, true_phase, 0.0, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed,
                       integrate=False)
    x, _, _ = generate(sig, 4 * n * k)
    noise_power = 2.0 * SCALE ** 2 / (1.0 + 10.0 ** (snr_db / 10.0))
    jam_power = noise_power * 10.0 ** (level_db / 10.0) if kind != "none" else 0.0
    x = x + interferer(kind, 4 * n * k, n, k, jam_power, rng)
    # The front end keeps the total level at SCALE rms per component
    x = x * np.sqrt(2.0 * SCALE ** 2 / (2.0 * SCALE ** 2 + jam_power))
    i8 = np.clip(np.round(x.real), -128, 127)
    q8 = np.clip(np.round(x.imag), -128, 127)
    qi, _ = requantize(i8, requant)
    qq, _ = requantize(q8, requant)
    out = {}
    on = dict(job, excise=1, exc_thr=thr)
    out["exact_exc"] = exact_detect(xm.Acquisition(on, code, qi, qq), code, on, base, true_phase)
    out["exact_off"] = exact_detect(xm.Acquisition(job, code, qi, qq), code, job, base, true_phase)
    cleaned, _ = xf.excise(x, n, k, thr)
    out["float_exc"] = float_cell_detect(cleaned, code, base, n, folds, k, job["excl"], 2, true_phase)
    cleaned, _ = xf.excise(qi.astype(np.float64) + 1j * qq.astype(np.float64), n, k, thr)
    out["float_exc_capture"] = float_cell_detect(cleaned, code, base, n, folds, k, job["excl"], 2, true_phase)
    out["float_off"] = float_cell_detect(x, code, base, n, folds, k, job["excl"], 2, true_phase)
    return snr_db, kind, out


def run_excision(options):
    snrs = [float(s) for s in np.arange(options.low, options.high + 1e-9, options.step)]
    kinds = INTERFERERS if options.interferer == "all" else (options.interferer,)
    thr = int(options.thr, 0)
    jobs = [(s, 100000 * (j + 1) + 1000 * i + t, options.log2n, options.folds, options.log2k, kind, thr,
             options.requant, options.level)
            for j, kind in enumerate(kinds) for i, s in enumerate(snrs) for t in range(options.trials)]
    print("excision loss study: N %d K %d F %d Nth 2, thr 0x%02x, REQUANT %d, interferer %.1f dB above the noise, "
          "%d trials at each of %d SNR points, cases %s, %d processes" % (
              1 << options.log2n, 1 << options.log2k, options.folds, thr, options.requant, options.level,
              options.trials, len(snrs), ", ".join(kinds), options.processes), flush=True)
    start = time.time()
    hits = {(kind, s): dict.fromkeys(CURVES, 0) for kind in kinds for s in snrs}
    with multiprocessing.Pool(options.processes) as pool:
        for count, (snr, kind, out) in enumerate(pool.imap_unordered(excision_trial, jobs, chunksize=2), 1):
            for curve in CURVES:
                hits[(kind, snr)][curve] += out[curve]
            if count % max(1, len(jobs) // 40) == 0:
                print("  %d of %d trials, %.0f s" % (count, len(jobs), time.time() - start), flush=True)
    failed = False
    summary = []
    for kind in kinds:
        pd = {curve: [hits[(kind, s)][curve] / options.trials for s in snrs] for curve in CURVES}
        print("interferer %s: Pd per SNR" % kind)
        print("SNR dB  " + "  ".join("%17s" % curve for curve in CURVES))
        for index, s in enumerate(snrs):
            print("%6.1f  " % s + "  ".join("%17.3f" % pd[curve][index] for curve in CURVES))
        at = {curve: crossing(snrs, pd[curve]) for curve in CURVES}
        text = {curve: "%.2f dB" % at[curve] if at[curve] is not None else "not reached" for curve in CURVES}
        print("Pd 0.9: bit-exact with excision %s, without excision %s; float with excision %s, float with "
              "excision on the 4-bit capture %s, float without excision %s" % tuple(text[c] for c in CURVES))
        if at["exact_exc"] is None or at["float_exc_capture"] is None:
            print("Pd 0.9 of the excision path not bracketed; widen the SNR range")
            failed = True
            continue
        path_loss = at["exact_exc"] - at["float_exc_capture"]
        verdict = "met" if path_loss <= 0.5 else "MISSED"
        failed |= path_loss > 0.5
        line = "%s: excision path loss %.2f dB (bit-exact against float on the same capture), target 0.5 dB: %s" % (
            kind, path_loss, verdict)
        if at["float_exc"] is not None:
            line += "; against float excision of the unquantized input %.2f dB, of which the 4-bit capture " \
                    "takes %.2f dB" % (at["exact_exc"] - at["float_exc"], at["float_exc_capture"] - at["float_exc"])
        print(line, flush=True)
        summary.append(line)
    print("summary:")
    for line in summary:
        print("  " + line)
    return 1 if failed else 0


def crossing(snrs, pd, target=0.9):
    """SNR where Pd first reaches the target, interpolated linearly."""
    for i in range(1, len(snrs)):
        if pd[i - 1] < target <= pd[i]:
            return snrs[i - 1] + (target - pd[i - 1]) * (snrs[i] - snrs[i - 1]) / (pd[i] - pd[i - 1])
    return None


def run_loss(options):
    snrs = [float(s) for s in np.arange(options.low, options.high + 1e-9, options.step)]
    if options.log2n + options.log2k > 14 or options.log2k > 2:
        print("K*N above 16,384 or K above 4")
        return 1
    jobs = [(s, 1000 * i + t, options.log2n, options.folds, options.fractional, options.log2k)
            for i, s in enumerate(snrs) for t in range(options.trials)]
    print("loss study: N %d K %d F %d Nth 2, %s chip delays, %d trials at each of %d SNR points, %d processes" % (
        1 << options.log2n, 1 << options.log2k, options.folds, "fractional" if options.fractional else "whole",
        options.trials, len(snrs), options.processes), flush=True)
    start = time.time()
    hits = {s: [0, 0] for s in snrs}
    with multiprocessing.Pool(options.processes) as pool:
        for count, (snr, exact, floating) in enumerate(pool.imap_unordered(loss_trial, jobs, chunksize=4), 1):
            hits[snr][0] += exact
            hits[snr][1] += floating
            if count % max(1, len(jobs) // 20) == 0:
                print("  %d of %d trials, %.0f s" % (count, len(jobs), time.time() - start), flush=True)
    pd_exact = [hits[s][0] / options.trials for s in snrs]
    pd_float = [hits[s][1] / options.trials for s in snrs]
    print("SNR dB   Pd bit-exact   Pd float")
    for s, a, b in zip(snrs, pd_exact, pd_float):
        print("%6.1f   %12.3f   %8.3f" % (s, a, b))
    at_exact = crossing(snrs, pd_exact)
    at_float = crossing(snrs, pd_float)
    if at_exact is None or at_float is None:
        print("Pd 0.9 not bracketed; widen the SNR range")
        return 1
    loss = at_exact - at_float
    print("Pd 0.9 at %.2f dB (bit-exact) and %.2f dB (float): loss %.2f dB, target 0.5 dB: %s" % (
        at_exact, at_float, loss, "met" if loss <= 0.5 else "MISSED"))
    return 0 if loss <= 0.5 else 1


SWEEP_SNR_DB = -5.0
F_RANGES = ((1, 2), (3, 4), (5, 8), (9, 16), (17, 32))
LENGTH_RANGES = ((1, 1 << 12), (1 << 12, 1 << 15), (1 << 15, 1 << 18), (1 << 18, 1 << 21), (1 << 21, 1 << 25))


def served_length(n, folds):
    """Shortest code that acquisition serves: no code phase met twice by one cell."""
    return max(folds + 2, 5) * n


def code_repeat(code):
    """Shortest shift below L after which the register's sequence from CODE_INIT repeats, directly or
    inverted, else None.

    The inverted sequence follows the recurrence too only when the taps are odd in number, and equal
    register contents give equal sequences, so D chips decide either kind of repeat.
    """
    degree, length = code.degree, code.length
    if length <= degree:
        return None
    chips = lfsr_sequence(code, length + degree).astype(np.int32)
    mask = (1 << degree) - 1
    first = code.init & mask
    targets = [first, first ^ mask] if len(code.tap_list()) % 2 else [first]
    chunk = 1 << 20
    for start in range(1, length, chunk):
        stop = min(length, start + chunk)
        window = np.zeros(stop - start, dtype=np.int32)
        for i in range(degree):
            window |= chips[start + i:stop + i] << i
        hit = np.flatnonzero(np.isin(window, targets))
        if hit.size:
            return start + int(hit[0])
    return None


def same_phase(code, true_phase, measured, span):
    """Whether a measured phase is right: within one chip of the true phase, or of a phase whose chips
    over the capture's span equal those of the true phase or their inverse (a code that repeats cannot
    tell them apart, because the metrics are magnitudes). Returns (right, made right by a repeat)."""
    length = code.length
    error = ((measured - true_phase + length / 2) % length) - length / 2
    if abs(error) <= 1.0:
        return True, False
    chips = code_chips(code)
    base = int(np.floor(true_phase))
    along = chips[np.mod(base + np.arange(span + 2), length)]
    for shift in range(int(np.ceil(error - 1.0)), int(np.floor(error + 1.0)) + 1):
        other = chips[np.mod(base + shift + np.arange(span + 2), length)]
        if np.array_equal(other, along) or np.array_equal(other, 1 - along):
            return True, True
    return False, False


def draw_code(rng):
    """Code of any degree, taps with g_D = 1, nonzero start state and length.

    The length is drawn from 1 to 2^D - 1, and in one case of eight from 2^D
    to 2^25 - 1, so that the code holds the register's sequence more than once.
    """
    degree = int(rng.integers(5, 26))
    taps = (1 << (degree - 1)) | int(rng.integers(0, 1 << (degree - 1)))
    init = int(rng.integers(1, 1 << degree))
    if degree < 25 and rng.integers(0, 8) == 0:
        length = int(rng.integers(1 << degree, 1 << 25))
    else:
        length = int(rng.integers(1, 1 << degree))
    return CodeConfig(taps, degree, init, length)


def draw_sweep_job(rng):
    """A job drawn across the ranges, redrawn until xt_seq would accept it.

    Returns (job, code, rejected reasons of the redraws).
    """
    redraws = []
    while True:
        log2n = int(rng.integers(10, 14))
        log2k = int(rng.integers(0, 3))
        log2p = int(rng.integers(0, 3))
        nth = int(rng.integers(1, 5))
        folds = int(rng.integers(1, 33))
        code = draw_code(rng)
        n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
        # Code step up to the coverage, and a window of one to three steps within the code
        cover = xm.coverage(folds, nth, log2n, log2p)
        step = int(rng.integers(1, cover + 1)) if cover else n
        steps = int(rng.integers(1, 4))
        span = min(code.length, int(rng.integers((steps - 1) * step + 1, steps * step + 1)))
        # Doppler step from half the recommended 1/(2*P*N*K) cycles per sample up to it, any centre
        largest = (1 << 31) >> (log2p + log2n + log2k)
        job = {"log2n": log2n, "folds": folds, "log2k": log2k, "nth": nth, "log2p": log2p, "step": step,
               "span": span, "win_start": int(rng.integers(0, code.length)), "ref_time": 0,
               "center_fcw": int(rng.integers(0, 1 << 32)), "step_fcw": int(rng.integers(largest // 2, largest + 1)),
               "bins": int(rng.integers(1, 256)), "excl": n // 64, "peak_thr": 2000 if nth == 1 else 0,
               "conf_thr": 0, "handoff": 0}
        reason = xm.check_job(job, code)
        if reason == 0:
            return job, code, redraws
        redraws.append(reason)


def sweep_case(seed, threshold="noise"):
    """One job drawn across the ranges at -5 dB through the bit-exact model."""
    rng = np.random.default_rng(seed)
    job, code, redraws = draw_sweep_job(rng)
    n, k, p = 1 << job["log2n"], 1 << job["log2k"], 1 << job["log2p"]
    length = code.length

    # Signal in one of the bins, within a quarter step of its centre
    signal_bin = int(rng.choice(xm.bin_order(job["bins"])))
    residual = float(rng.uniform(-0.25, 0.25))
    word = job["center_fcw"] + (signal_bin + residual) * job["step_fcw"]
    fcw = (word % 2.0 ** 32) / 2.0 ** 32
    true_phase = (job["win_start"] + int(rng.integers(0, job["span"]))) % length + float(rng.uniform(0, 1))
    sig = SignalConfig(code, k, SWEEP_SNR_DB, true_phase, fcw, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed)
    _, i8, q8 = generate(sig, 2 * (p + 1) * n * k)
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)

    # Confirmation threshold at five times the noise metric, or at half the signal's metric 2(P+1)NKr
    if threshold == "signal":
        amplitude = np.sqrt(2.0 * SCALE ** 2 * 10.0 ** (SWEEP_SNR_DB / 10.0) / (1.0 + 10.0 ** (SWEEP_SNR_DB / 10.0)))
        job["conf_thr"] = int(0.5 * 2 * (p + 1) * n * k * amplitude * 2.0 ** (11 - REQUANT))
    else:
        di, dq = xm.wipe_stream(qi, qq, 0, n, k)
        job["conf_thr"] = int(5 * noise_metric(di, dq, n, k) * (p + 1) / 2)
    result = xm.Acquisition(job, code, qi, qq).run()

    # Score phase and bin
    period = code_repeat(code)
    effective = min(length, period) if period else length
    measured = None
    found_bin = None
    outcome = "not found"
    repeat = False
    if result["state"] == 3:
        measured = result["chips"] + result["frac"] / 256.0
        found_bin = (result["bin"] ^ 0x80) - 0x80
        right, repeat = same_phase(code, true_phase, measured, 2 * (p + 1) * n + 1)
        if not right:
            outcome = "wrong phase"
        elif found_bin != signal_bin:
            outcome = "wrong bin"
        else:
            outcome = "correct"
    case = {"seed": seed, "n": n, "k": k, "p": p, "folds": job["folds"], "nth": job["nth"],
            "degree": code.degree, "length": length, "effective": effective,
            "served": period is None and length >= served_length(n, job["folds"]), "outcome": outcome, "repeat": repeat,
            "bins": job["bins"], "signal_bin": signal_bin, "step_share": job["step_fcw"] * 2.0 * n * k * p / 2.0 ** 32,
            "redraws": redraws}
    case["summary"] = (
        "seed %d N %d K %d P %d F %d Nth %d code D %d taps 0x%x init 0x%x L %d%s step %d span %d from %d, "
        "bins %d step 0x%x centre 0x%08x, signal bin %d%+.2f phase %.2f -> state %d phase %s bin %s: %s" % (
            seed, n, k, p, job["folds"], job["nth"], code.degree, code.taps, code.init, length,
            " (register repeats after %d)" % period if period else "", job["step"], job["span"], job["win_start"],
            job["bins"], job["step_fcw"], job["center_fcw"], signal_bin, residual, true_phase, result["state"],
            "%.2f" % measured if measured is not None else "-", found_bin if found_bin is not None else "-",
            outcome) + ("" if case["served"] else ", code not served (%d chips)" % served_length(n, job["folds"])))
    return case


def share(hits, total):
    return "%d of %d (%.1f %%)" % (hits, total, 100.0 * hits / total) if total else "none drawn"


def run_sweep(options):
    seeds = list(range(options.first_seed, options.first_seed + options.cases))
    print("parameter sweep at %.0f dB: %d cases from seed %d, %d processes" % (
        SWEEP_SNR_DB, len(seeds), options.first_seed, options.processes), flush=True)
    start = time.time()
    cases = []
    with multiprocessing.Pool(options.processes) as pool:
        run = functools.partial(sweep_case, threshold=options.threshold)
        for count, case in enumerate(pool.imap_unordered(run, seeds), 1):
            cases.append(case)
            if case["outcome"] != "correct":
                print("MISS " + case["summary"], flush=True)
            if count % max(1, len(seeds) // 10) == 0:
                print("  %d of %d cases, %.0f s" % (count, len(seeds), time.time() - start), flush=True)
    cases.sort(key=lambda c: c["seed"])

    # Count the redrawn jobs by rejection reason
    reasons = {}
    for case in cases:
        for reason in case["redraws"]:
            reasons[reason] = reasons.get(reason, 0) + 1
    print("redrawn jobs that xt_seq would reject: %d (%s)" % (
        sum(reasons.values()), ", ".join("reason %d: %d" % (r, reasons[r]) for r in sorted(reasons))))

    # Report by parameter and range
    def line(name, chosen):
        hits = sum(c["outcome"] == "correct" for c in chosen)
        kinds = {}
        for c in chosen:
            if c["outcome"] != "correct":
                kinds[c["outcome"]] = kinds.get(c["outcome"], 0) + 1
        detail = ", ".join("%d %s" % (kinds[kind], kind) for kind in sorted(kinds))
        print("  %-46s %s%s" % (name, share(hits, len(chosen)), "; " + detail if detail else ""))

    groups = [("N", "n", sorted({c["n"] for c in cases})), ("K", "k", (1, 2, 4)), ("P", "p", (1, 2, 4)),
              ("Nth", "nth", (1, 2, 3, 4))]
    for label, key, values in groups:
        print("by %s:" % label)
        for value in values:
            line("%s %d" % (label, value), [c for c in cases if c[key] == value])
    print("by F:")
    for low, high in F_RANGES:
        line("F %d to %d" % (low, high), [c for c in cases if low <= c["folds"] <= high])
    print("by code length (the shorter of L and the register's repeat):")
    for low, high in LENGTH_RANGES:
        line("%d to %d chips" % (low, high - 1), [c for c in cases if low <= c["effective"] < high])
    line("served: max(F + 2, 5) * N or more, no repeat", [c for c in cases if c["served"]])
    for p in (1, 2, 4):
        line("  of which P %d" % p, [c for c in cases if c["served"] and c["p"] == p])
    line("  of which signal in bin 0, +1 or -1", [c for c in cases if c["served"] and abs(c["signal_bin"]) <= 1])
    line("shorter, or repeating within L", [c for c in cases if not c["served"]])
    print("by Doppler span and step (the step as a share of 1/(2*P*N*K)):")
    line("bins 1 to 3", [c for c in cases if c["bins"] <= 3])
    line("bins 4 to 255", [c for c in cases if c["bins"] > 3])
    line("signal in bin 0, +1 or -1", [c for c in cases if abs(c["signal_bin"]) <= 1])
    line("signal in another bin", [c for c in cases if abs(c["signal_bin"]) > 1])
    line("step 0.50 to 0.75", [c for c in cases if c["step_share"] < 0.75])
    line("step 0.75 to 1.00", [c for c in cases if c["step_share"] >= 0.75])
    repeats = sum(c["repeat"] for c in cases)
    print("right phases that only the code's repeat makes right: %d" % repeats)

    good = sum(c["outcome"] == "correct" for c in cases)
    met = good >= 0.95 * len(cases)
    print("correct phase and bin in %s, target 95 %%: %s (%.0f s)" % (
        share(good, len(cases)), "met" if met else "MISSED", time.time() - start))
    return 0 if met else 1


def codes_trial(arguments):
    """One job on a code of the given length with a primitive polynomial: not found, or the phase right or wrong."""
    seed, log2n, log2k, log2p, folds, nth, length, snr_db = arguments
    rng = np.random.default_rng(seed)
    n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
    degree = max(5, length.bit_length())
    while True:
        taps = (1 << (degree - 1)) | int(rng.integers(0, 1 << (degree - 1)))
        if galois.Poly.Degrees([0] + CodeConfig(taps, degree, 1, 1).tap_list()).is_primitive():
            break
    code = CodeConfig(taps, degree, int(rng.integers(1, 1 << degree)), length)
    step = xm.coverage(folds, nth, log2n, log2p)
    job = {"log2n": log2n, "folds": folds, "log2k": log2k, "nth": nth, "log2p": log2p, "step": step,
           "span": min(length, step), "win_start": int(rng.integers(0, length)), "ref_time": 0, "center_fcw": 0,
           "step_fcw": (1 << 31) >> (log2p + log2n + log2k), "bins": 1, "excl": n // 64,
           "peak_thr": 2000 if nth == 1 else 0, "conf_thr": 0, "handoff": 0}
    true_phase = (job["win_start"] + int(rng.integers(0, job["span"]))) % length + float(rng.uniform(0, 1))
    sig = SignalConfig(code, k, snr_db, true_phase, 0.0, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed)
    _, i8, q8 = generate(sig, 2 * (p + 1) * n * k)
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    di, dq = xm.wipe_stream(qi, qq, 0, n, k)
    job["conf_thr"] = int(5 * noise_metric(di, dq, n, k) * (p + 1) / 2)
    result = xm.Acquisition(job, code, qi, qq).run()
    if result["state"] != 3:
        return length, "not found"
    right, _ = same_phase(code, true_phase, result["chips"] + result["frac"] / 256.0, 2 * (p + 1) * n + 1)
    return length, "correct" if right else "wrong"


def run_codes(options):
    n = 1 << options.log2n
    shape = {"log2n": options.log2n, "folds": options.folds, "log2k": options.log2k, "nth": options.nth,
             "log2p": options.log2p, "step": max(1, xm.coverage(options.folds, options.nth, options.log2n,
                                                                 options.log2p)),
             "span": 1, "bins": 1, "excl": n // 64, "peak_thr": 1, "handoff": 0, "step_fcw": 0}
    reason = xm.check_job(shape, CodeConfig())
    if reason:
        print("xt_seq rejects this job shape with reason %d" % reason)
        return 1
    lengths = [int(round(float(text[:-1]) * n)) if text.endswith("N") else int(text)
               for text in options.lengths.split(",")]
    print("code length study: N %d K %d P %d F %d Nth %d at %.1f dB, %d trials per length, primitive "
          "polynomials, served from %d chips" % (n, 1 << options.log2k, 1 << options.log2p, options.folds,
                                                 options.nth, options.snr, options.trials,
                                                 served_length(n, options.folds)), flush=True)
    jobs = [(options.first_seed + 1000 * i + t, options.log2n, options.log2k, options.log2p, options.folds,
             options.nth, length, options.snr) for i, length in enumerate(lengths) for t in range(options.trials)]
    counts = {length: {"correct": 0, "not found": 0, "wrong": 0} for length in lengths}
    with multiprocessing.Pool(options.processes) as pool:
        for length, outcome in pool.imap_unordered(codes_trial, jobs, chunksize=4):
            counts[length][outcome] += 1
    print("       L     L/N  right phase  not found  wrong phase")
    for length in lengths:
        c = counts[length]
        print("%8d  %6.2f  %11d  %9d  %11d" % (length, length / n, c["correct"], c["not found"], c["wrong"]))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("study", choices=["loss", "sweep", "excision", "codes"])
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--low", type=float, default=-18.0)
    parser.add_argument("--high", type=float, default=-10.0)
    parser.add_argument("--step", type=float, default=1.0)
    parser.add_argument("--log2n", type=int, default=12)
    parser.add_argument("--folds", type=int, default=10)
    parser.add_argument("--log2k", type=int, default=0, help="loss study at K = 2^log2k samples per chip")
    parser.add_argument("--cases", type=int, default=200)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--fractional", action="store_true",
                        help="loss study with a random fractional chip delay and integrate-and-dump sampling")
    parser.add_argument("--interferer", choices=INTERFERERS + ("all",), default="all",
                        help="excision study: interferer case")
    parser.add_argument("--thr", default="0x60", help="excision study: JOB_EXCISE threshold factor")
    parser.add_argument("--requant", type=int, default=REQUANT, help="excision study: REQUANT shift")
    parser.add_argument("--level", type=float, default=20.0, help="excision study: interferer dB above the noise")
    parser.add_argument("--threshold", choices=("noise", "signal"), default="noise",
                        help="sweep: JOB_CONF_THR at five times the noise metric or at half the signal's metric")
    parser.add_argument("--nth", type=int, default=2, help="code length study: Nth")
    parser.add_argument("--log2p", type=int, default=0, help="code length study: P = 2^log2p")
    parser.add_argument("--snr", type=float, default=5.0, help="code length study: SNR per sample, dB")
    parser.add_argument("--lengths", default="0.5N,0.9N,1.5N,2.1N,3.1N,4.1N,6N,10N,20N",
                        help="code length study: lengths in chips, or multiples of N with a trailing N")
    parser.add_argument("--processes", type=int, default=multiprocessing.cpu_count())
    options = parser.parse_args()
    studies = {"loss": run_loss, "sweep": run_sweep, "excision": run_excision, "codes": run_codes}
    return studies[options.study](options)


if __name__ == "__main__":
    sys.exit(main())
