#!/usr/bin/env python3
"""Implementation loss study and parameter sweep on the acquisition models"""
import argparse
import multiprocessing
import sys
import time

import numpy as np

import xt_float as xf
import xt_model as xm
from xt_code import CodeConfig
from xt_ingress import requantize
from xt_signal import SignalConfig, generate

REQUANT = 3
SCALE = 24.0
CODES = {10: [3, 10], 11: [2, 11], 15: [1, 15], 17: [3, 17], 18: [7, 18], 20: [3, 20], 21: [2, 21], 23: [5, 23]}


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


def sweep_case(seed):
    """One random job at -5 dB through the bit-exact model."""
    rng = np.random.default_rng(seed)
    # K of 1, 2 or 4 and every N with K*N up to 16,384
    log2k = int(rng.integers(0, 3))
    log2n = int(rng.integers(10, min(13, 14 - log2k) + 1))
    n, k = 1 << log2n, 1 << log2k
    nth = int(rng.integers(1, 5))
    folds = int(rng.integers(5 if nth == 4 else 3, 17))
    degrees = [d for d in CODES if (1 << (d - 1)) > 2 * folds * n]
    degree = int(rng.choice(degrees))
    taps = sum(1 << (t - 1) for t in CODES[degree])
    length = int(rng.integers(1 << (degree - 1), 1 << degree))
    code = CodeConfig(taps, degree, int(rng.integers(1, 1 << degree)), length)
    # Fold factor from its own generator, so the draws above stay those of P = 1: any legal P with K*P up
    # to 4 and N*K*P up to 16,384, Nth of 3 and 4 becoming 1 and 2 and F raised above 2P where P is above 1
    fold_rng = np.random.default_rng(seed + 1000000)
    log2p = int(fold_rng.choice([p for p in range(3) if log2k + p <= 2 and log2n + log2k + p <= 14]))
    p = 1 << log2p
    if log2p:
        nth = nth - 2 if nth > 2 else nth
        folds = max(folds, 2 * p + 1 + int(fold_rng.integers(0, 4)))
        if (1 << (degree - 1)) <= 2 * folds * n:
            degree = int(fold_rng.choice([d for d in CODES if (1 << (d - 1)) > 2 * folds * n]))
            taps = sum(1 << (t - 1) for t in CODES[degree])
            length = int(fold_rng.integers(1 << (degree - 1), 1 << degree))
            code = CodeConfig(taps, degree, int(fold_rng.integers(1, 1 << degree)), length)
    step = xm.coverage(folds, nth, log2n, log2p)
    # The Doppler step of the coherent length P*N*K
    job = {"log2n": log2n, "folds": folds, "log2k": log2k, "nth": nth, "step": step, "log2p": log2p,
           "span": min(length, step * int(rng.integers(1, 3))), "win_start": int(rng.integers(0, length)),
           "ref_time": 0, "center_fcw": 0, "step_fcw": (1 << 32) // (2 * n * k * p), "bins": int(rng.integers(1, 4)),
           "excl": n // 64, "peak_thr": 2000 if nth == 1 else 0, "conf_thr": 0}
    bins = xm.bin_order(job["bins"])
    signal_bin = int(rng.choice(bins))
    fcw = signal_bin * job["step_fcw"] / 2.0 ** 32
    offset = int(rng.integers(0, job["span"]))
    true_phase = (job["win_start"] + offset) % length + float(rng.uniform(0, 1))
    sig = SignalConfig(code, k, -5.0, true_phase, fcw, float(rng.uniform(0, 2 * np.pi)), (), SCALE, seed)
    x, i8, q8 = generate(sig, 2 * (p + 1) * n * k)
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    di, dq = xm.wipe_stream(qi, qq, 0, n, k)
    # The metric sums 2(P+1) sub-block magnitudes, four at P = 1
    job["conf_thr"] = int(5 * noise_metric(di, dq, n, k) * (p + 1) / 2)
    result = xm.Acquisition(job, code, qi, qq).run()
    measured = None
    ok = False
    if result["state"] == 3:
        measured = result["chips"] + result["frac"] / 256.0
        error = ((measured - true_phase + length / 2) % length) - length / 2
        ok = abs(error) <= 1.0 and ((result["bin"] ^ 0x80) - 0x80) == signal_bin
    summary = "seed %d N %d K %d P %d F %d Nth %d L %d bins %d signal bin %d phase %.2f -> state %s phase %s bin %s" % (
        seed, n, k, p, folds, nth, length, job["bins"], signal_bin, true_phase, result["state"],
        "%.2f" % measured if measured is not None else "-",
        ((result["bin"] ^ 0x80) - 0x80) if "bin" in result else "-")
    return ok, summary, k, n, p


def run_sweep(options):
    seeds = list(range(options.first_seed, options.first_seed + options.cases))
    print("parameter sweep at -5 dB: %d cases, %d processes" % (len(seeds), options.processes), flush=True)
    start = time.time()
    good = 0
    misses = []
    by_k = {}
    by_kn = {}
    by_p = {}
    with multiprocessing.Pool(options.processes) as pool:
        for count, (ok, summary, k, n, p) in enumerate(pool.imap_unordered(sweep_case, seeds), 1):
            good += ok
            for table, key in ((by_k, k), (by_kn, (k, n)), (by_p, p)):
                table.setdefault(key, [0, 0])
                table[key][0] += ok
                table[key][1] += 1
            if not ok:
                misses.append(summary)
                print("MISS " + summary, flush=True)
            if count % max(1, len(seeds) // 10) == 0:
                print("  %d of %d cases, %.0f s" % (count, len(seeds), time.time() - start), flush=True)
    # Report each K, and each N within it
    for k in sorted(by_k):
        hits, total = by_k[k]
        sizes = ", ".join("N %d: %d of %d" % (n, by_kn[(k, n)][0], by_kn[(k, n)][1])
                          for kk, n in sorted(by_kn) if kk == k)
        print("K %d: %d of %d correct (%.1f %%); %s" % (k, hits, total, 100.0 * hits / total, sizes))
    for p in sorted(by_p):
        hits, total = by_p[p]
        print("P %d: %d of %d correct (%.1f %%)" % (p, hits, total, 100.0 * hits / total))
    share = good / len(seeds)
    print("correct phase and bin in %d of %d cases (%.1f %%), target 95 %%: %s" % (
        good, len(seeds), 100 * share, "met" if share >= 0.95 else "MISSED"))
    return 0 if share >= 0.95 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("study", choices=["loss", "sweep", "excision"])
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
    parser.add_argument("--processes", type=int, default=multiprocessing.cpu_count())
    options = parser.parse_args()
    studies = {"loss": run_loss, "sweep": run_sweep, "excision": run_excision}
    return studies[options.study](options)


if __name__ == "__main__":
    sys.exit(main())
