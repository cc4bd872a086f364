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

LOG2N = 12
FOLDS = 10
EXCL_SHIFT = 6


# Floating-point search at fold factor P

def fold_windows(x, n, k, fold):
    """Windows of a capture in arrival order: w[c, i, p] of 2N points, positions pN .. pN+2N-1."""
    x = np.asarray(x)[:2 * (fold + 1) * n * k].reshape(2, (fold + 1) * n, k)
    index = np.arange(fold)[:, None] * n + np.arange(2 * n)[None, :]
    return x[:, index, :].transpose(0, 3, 1, 2)


def fold_correlate(x, spectrum, n, k, fold):
    """Fused circular correlation of each channel over its K phases and P windows."""
    spectra = np.fft.fft(fold_windows(x, n, k, fold), axis=-1)
    fused = (spectra * np.conj(spectrum)).sum(axis=(1, 2))
    return np.fft.ifft(fused, axis=-1)


def fold_td_metric(x, code, phase, n, k, fold):
    """Sum over the 2(P+1) sub-blocks of N*K samples of |correlation| with the code at a phase."""
    total = 2 * (fold + 1) * n * k
    s = np.arange(total)
    chips = code_signs(code)[np.mod(phase + np.floor_divide(s, k), code.length)]
    prod = np.asarray(x)[:total] * chips
    return float(np.abs(prod.reshape(2 * (fold + 1), n * k).sum(axis=1)).sum())


def fold_segment_range(chan, pos, n, k, folds, fold):
    """Segment bounds of one member at fold factor P (P = 1 gives the verifier's table)."""
    full = k <= pos < n
    first = chan * (fold + 1)
    if full:
        return -first - (fold - 1), folds - 1 - first
    return -first - fold, folds - first


def fold_groups(peaks, n, k, folds, fold, nth, strength):
    """Verified groups of a cell; at P above 1 the members of one channel count once."""
    kept = [number for number, p in enumerate(peaks) if p[3]]
    if not kept:
        return [], 0

    def agree(a, b):
        t = (a - b) % n
        return min(t, n - t) <= 1

    sets = {}
    for number in kept:
        members = tuple(m for m in kept if agree(peaks[number][1], peaks[m][1]))
        sets.setdefault(members, number)
    groups = []
    for members, defining in sets.items():
        leader = min(members, key=lambda m: (-strength(peaks[m]), m))
        d = peaks[leader][1] % n
        lo, hi = (-1, folds) if fold == 1 else (-fold, folds)
        for m in members:
            e = peaks[m][1] % n
            shift = 1 if d - e > n // 2 else (-1 if d - e < -(n // 2) else 0)
            a, b = fold_segment_range(peaks[m][0], peaks[m][1], n, k, folds, fold)
            lo, hi = max(lo, a + shift), min(hi, b + shift)
        ns = len(members) if fold == 1 else len({peaks[m][0] for m in members})
        groups.append({"ns": ns, "leader": leader, "defining": defining, "strength": strength(peaks[leader]),
                       "d": d, "lo": lo, "hi": hi, "members": members})
    cell_ns = max(g["ns"] for g in groups)
    verified = [g for g in groups if g["ns"] >= nth and g["lo"] <= g["hi"]]
    verified.sort(key=lambda g: (-g["ns"], -g["strength"], g["leader"], g["defining"]))
    return verified, cell_ns


def float_fold_cell(x, code, base, n, folds, k, fold, excl):
    """Correlation and the four kept peaks of one cell on a wiped capture."""
    y = fold_correlate(x, xf.replica_spectrum(code, base, n, folds), n, k, fold)
    peaks = []
    for c in range(2):
        result, _ = xm.peak_search_float(np.abs(y[c]) ** 2, excl)
        for pos, val in result:
            peaks.append((c, pos, val, True))
    return y, peaks


def phase_error(phase, true_phase, length):
    return abs(((phase - true_phase + length // 2) % length) - length // 2)


def float_fold_detect(x, code, base, n, folds, k, fold, excl, nth, true_phase):
    """Float cell decision: the first verified group's best candidate lies within a chip of the truth."""
    _, peaks = float_fold_cell(x, code, base, n, folds, k, fold, excl)
    groups, _ = fold_groups(peaks, n, k, folds, fold, nth, strength=lambda p: p[2])
    for group in groups:
        candidates = []
        for j in range(group["lo"], group["hi"] + 1):
            phase = (base + j * n - group["d"]) % code.length
            candidates.append((fold_td_metric(x, code, phase, n, k, fold), phase))
        _, phase = max(candidates)
        return phase_error(phase, true_phase, code.length) <= 1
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
    return 2 * (fold + 1) * n * k


def pick_phase(rng, code, folds, fold, n):
    """Replica base and a true code phase inside the cell's coverage (F - 2P segments)."""
    base = int(rng.integers(0, code.length))
    segment = int(rng.integers(0, folds - 2 * fold))
    return base, (base + segment * n - int(rng.integers(0, n))) % code.length


# Doppler step and rate (float model, noise-free)

def peak_power(x, code, base, n, folds, k, fold):
    """Largest fused power of each channel."""
    y = fold_correlate(x, xf.replica_spectrum(code, base, n, folds), n, k, fold)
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
    key, snr_db, seed, fold, log2n, log2k, fcw, rate, epsilon, flips = arguments
    rng = np.random.default_rng(seed)
    n, k = 1 << log2n, 1 << log2k
    code = CodeConfig()
    base, true_phase = pick_phase(rng, code, FOLDS, fold, n)
    x = fold_signal(code, k, snr_db, true_phase, fold_count(fold, n, k), rng, fcw=fcw, rate=rate,
                    epsilon=epsilon, carrier_phase=float(rng.uniform(0, 2 * np.pi)), flips=flips)
    return key, snr_db, float_fold_detect(x, code, base, n, FOLDS, k, fold, n >> EXCL_SHIFT, 2, true_phase)


def float_curves(cases, snrs, trials, processes, label):
    """Pd at each SNR of each case {key: (fold, log2n, log2k, fcw, rate, epsilon, flips)}; returns Pd 0.9 SNRs."""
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
        cases["P %d rule edge" % fold] = (fold, options.log2n, options.log2k, 1.0 / (4 * fold * n * k), 0.0, 0.0, ())
        snrs["P %d rule edge" % fold] = snr_range(centre - 3.0, centre + 3.0, 1.0)
        cases["P %d P=1 step edge" % fold] = (fold, options.log2n, options.log2k, 1.0 / (4 * n * k), 0.0, 0.0, ())
        snrs["P %d P=1 step edge" % fold] = snr_range(centre - 2.0, centre + 8.0 if fold == 4 else centre + 5.0, 1.0)
    at = float_curves(cases, snrs, options.trials, options.processes, "doppler")
    for key in cases:
        print("  %s: Pd 0.9 at %s" % (key, text_db(at[key])))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("study", choices=["doppler"])
    parser.add_argument("--log2n", type=int, default=LOG2N)
    parser.add_argument("--log2k", type=int, default=0)
    parser.add_argument("--folds", type=int, nargs="+", default=[1, 2, 4], help="fold factors P")
    parser.add_argument("--rates", type=float, nargs="+", default=[2.5e-10, 1e-9, 4e-9],
                        help="Doppler rates in cycles per sample per sample")
    parser.add_argument("--draws", type=int, default=16)
    parser.add_argument("--trials", type=int, default=0)
    parser.add_argument("--processes", type=int, default=4)
    options = parser.parse_args()
    studies = {"doppler": run_doppler}
    return studies[options.study](options)


if __name__ == "__main__":
    sys.exit(main())
