#!/usr/bin/env python3
"""Input folding check of the bit-exact and floating-point models"""
import argparse
import sys

import numpy as np

import xt_float as xf
import xt_model as xm
from xt_code import CodeConfig
from xt_ingress import capture_address, capture_length, capture_words, requantize, unpack_capture
from xt_signal import SignalConfig, generate

REQUANT = 3
SCALE = 24.0
AMPLITUDE = 40.0

# Configurations (log2 P, log2 K, log2 N, F) at every legal product K*P
CONFIGS = [(1, 0, 10, 6), (1, 1, 10, 7), (2, 0, 10, 10), (1, 0, 13, 5), (2, 0, 12, 9)]


def fold_job(log2p, log2k, log2n, folds, window):
    """One-step job over the window at the coverage, three bins at the Doppler step 1/(2*P*N*K)."""
    n = 1 << log2n
    step = xm.coverage(folds, 2, log2n, log2p)
    return {"log2n": log2n, "folds": folds, "log2k": log2k, "log2p": log2p, "nth": 2, "step": step,
            "win_start": window, "span": step, "ref_time": 0, "center_fcw": 0x01234567,
            "step_fcw": (1 << 32) >> (log2n + log2k + log2p + 1), "bins": 3, "excl": n // 64, "peak_thr": 0,
            "conf_thr": 0}


def clean_capture(code, phase, cycles, n, k, p):
    """Noise-free capture at a whole chip phase; returns (complex input, 4-bit I, 4-bit Q)."""
    sig = SignalConfig(code, k, 0.0, phase, cycles, 0.3, (), SCALE, 1, False, AMPLITUDE, False)
    x, i8, q8 = generate(sig, capture_length(n, k, p))
    qi, _ = requantize(i8, REQUANT)
    qq, _ = requantize(q8, REQUANT)
    return x, qi, qq


def check_layout(failures):
    """Capture layout of every legal N, K and P: fits the four capture banks, one word per four samples."""
    for log2p in range(3):
        for log2k in range(3 - log2p):
            for log2n in range(10, 15 - log2k - log2p):
                n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
                total = capture_length(n, k, p)
                lane, address, byte = capture_address(np.arange(total), n, k, p)
                words = set(zip(lane.tolist(), (address * 4 + byte).tolist()))
                ok = len(words) == total and address.max() < 0x2000
                # Channel 1 in capture bank 0 of each lane, channel 2 in bank 1
                chan = np.arange(total) // (total // 2)
                ok &= bool(np.all((address >> 12) == chan))
                # The two positions of an engine beat (m and m + N of a window) in different lanes
                m = (np.arange(total) % (total // 2)) // k
                ok &= bool(np.all(lane == (m // n) & 1))
                rng = np.random.default_rng(log2n * 16 + log2k * 4 + log2p)
                qi = rng.integers(-7, 8, total)
                qq = rng.integers(-7, 8, total)
                back_i, back_q = unpack_capture(capture_words(qi, qq, n, k, p), n, k, p)
                ok &= bool(np.array_equal(back_i, qi) and np.array_equal(back_q, qq))
                if not ok:
                    failures.append("layout N %d K %d P %d" % (n, k, p))
    print("capture layout at every legal N, K and P: %s" % ("fails" if failures else "ok"), flush=True)


def check_rejections(failures):
    """Reasons 17 to 20 and reason 7 with the coverage C(F, Nth, P)."""
    code = CodeConfig()
    base = {"log2n": 12, "folds": 10, "log2k": 0, "log2p": 1, "nth": 2, "step": 6 << 12, "span": 6 << 12,
            "peak_thr": 0, "bins": 1, "excl": 0, "handoff": 0, "step_fcw": 0}
    cases = [
        ({}, 0), ({"step": (6 << 12) + 1}, 7), ({"log2p": 3}, 17), ({"log2k": 1, "log2p": 2}, 17),
        ({"log2n": 13, "log2k": 1, "log2p": 1}, 17), ({"log2n": 13, "log2p": 1, "step": 1}, 0),
        ({"nth": 3}, 18), ({"nth": 4}, 18), ({"folds": 4, "step": 1}, 19), ({"folds": 8, "log2p": 2, "step": 1}, 19),
        ({"folds": 9, "log2p": 2, "step": 1 << 12}, 0), ({"folds": 9, "log2p": 2, "step": (1 << 12) + 1}, 7),
        ({"excise": 1, "exc_thr": 0x60, "log2n": 13, "folds": 8, "step": 1}, 20),
        ({"excise": 1, "exc_thr": 0x60, "log2n": 12, "log2p": 2, "step": 1}, 20),
        ({"excise": 1, "exc_thr": 0x60, "log2n": 11, "log2p": 2, "step": 1}, 0),
        ({"excise": 1, "exc_thr": 0x60, "log2n": 12, "log2p": 1}, 0),
    ]
    before = len(failures)
    for change, reason in cases:
        job = dict(base, **change)
        got = xm.check_job(job, code)
        if got != reason:
            failures.append("reason %d expected for %s, got %d" % (reason, change, got))
    print("rejection reasons 7 and 17 to 20: %d cases, %s" % (
        len(cases), "fails" if len(failures) > before else "ok"), flush=True)


def check_rate(failures):
    """Replica slots and cycles per bin of the worked configurations."""
    cases = [
        # (log2n, log2k, log2p, S, kept, cycles)
        (12, 0, 0, 4, True, 40960), (12, 0, 0, 6, True, 57344),
        (12, 0, 1, 6, True, 65536), (12, 0, 2, 16, False, 229376), (12, 0, 2, 4, True, 65536),
    ]
    before = len(failures)
    for log2n, log2k, log2p, steps, kept, cycles in cases:
        got = (xm.replica_kept(log2n, log2k, log2p, steps), xm.bin_cycles(log2n, log2k, log2p, steps))
        if got != (kept, cycles):
            failures.append("rate N %d K %d P %d S %d: expected %s, got %s" % (
                1 << log2n, 1 << log2k, 1 << log2p, steps, (kept, cycles), got))
    print("replica slots and cycles per bin: %s" % ("fails" if len(failures) > before else "ok"), flush=True)


def check_decision(failures):
    """Ns at P above 1: a channel's two peaks N apart count once, adjacent ones twice."""
    n, k, folds = 1024, 1, 10
    before = len(failures)
    cases = [
        # (peaks as (chan, pos), Ns at P = 1, Ns at P above 1)
        (((0, 300), (0, 300 + n), (1, 300), (1, 300 + n)), 4, 2),
        (((0, 300), (0, 300 + n), (1, 700), (1, 900)), 2, 1),
        (((0, 300), (0, 301 + n), (1, 300), (1, 1500)), 3, 2),
        (((0, 300), (0, 301), (1, 300), (1, 1500)), 3, 3),
        (((0, 2 * n - 1), (0, 0), (1, 1500), (1, 20)), 2, 2),
        (((0, n - 1), (0, 0), (1, 1500), (1, 20)), 2, 1),
    ]
    for positions, ns1, nsp in cases:
        peaks = [(c, pos, 1000 - 10 * number, True) for number, (c, pos) in enumerate(positions)]
        for p, expected in ((1, ns1), (2, nsp), (4, nsp)):
            _, ns = xm.cell_groups(peaks, [0, 0], n, k, folds, 1, p=p)
            float_ns = xf.agreement(peaks, n, p)[0]
            if ns != expected:
                failures.append("Ns of %s at P %d: expected %d, got %d" % (positions, p, expected, ns))
            if all(pos % n == positions[0][1] % n for _, pos in positions) and float_ns != expected:
                failures.append("float Ns of %s at P %d: expected %d, got %d" % (positions, p, expected, float_ns))
    print("Ns of a channel's peaks N apart or adjacent: %d cases, %s" % (
        len(cases), "fails" if len(failures) > before else "ok"), flush=True)


def check_transition(failures):
    """Data transition at channel-1 position N + N/2: no fused peak in channel 1 at P = 2, a full one at P = 1."""
    log2n, folds = 12, 10
    n = 1 << log2n
    d = n // 2
    code = CodeConfig()
    for log2p in (0, 1):
        p = 1 << log2p
        job = fold_job(log2p, 0, log2n, folds, 40000)
        base = 40000 + n
        phase = base + 2 * n - d
        sig = SignalConfig(code, 1, 0.0, phase, 0.0, 0.3, (n + d,), SCALE, 1, False, AMPLITUDE, False)
        _, i8, q8 = generate(sig, capture_length(n, 1, p))
        qi, _ = requantize(i8, REQUANT)
        qq, _ = requantize(q8, REQUANT)
        acq = xm.Acquisition(job, code, qi, qq)
        peaks, exps = acq.cell(acq.spectra(0), base)
        strength = [max(val * 4.0 ** exps[c] for c2, pos, val, _ in peaks if c2 == c) for c in range(2)]
        # The inverse transform is unnormalized, so a full peak is 2N * P*N times the 4-bit amplitude
        expected = float(2 * n * p * n * AMPLITUDE / 8) ** 2
        ratio = [value / expected for value in strength]
        ok = ratio[1] > 0.5 and (ratio[0] < 0.05 if p > 1 else ratio[0] > 0.5)
        print("data transition at channel-1 position N + N/2, P %d: strongest fused peak per channel %.3f and %.3f "
              "of a full one" % (p, ratio[0], ratio[1]), flush=True)
        if not ok:
            failures.append("data transition at P %d: channel peaks %.3f and %.3f of a full one" % (p, *ratio))


def check_detection(log2p, log2k, log2n, folds, at_end, failures):
    """Clean signal at the window's first or last chip in bin -1: detected at the right phase and bin."""
    n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
    code = CodeConfig()
    window = 40000
    job = fold_job(log2p, log2k, log2n, folds, window)
    phase = window + (job["step"] - 1 if at_end else 0)
    word = (job["center_fcw"] - job["step_fcw"]) & xm.MASK32
    cycles = word / 2.0 ** 32
    cycles = cycles - 1.0 if cycles >= 0.5 else cycles
    x, qi, qq = clean_capture(code, phase, cycles, n, k, p)
    di, dq = xm.wipe_stream(qi, qq, word, n, k, p)
    job["conf_thr"] = xm.correlate(di, dq, code, phase, 0, n, k, p) // 2
    label = "P %d K %d N %d F %d, phase at the window's %s chip" % (p, k, n, folds, "last" if at_end else "first")
    problems = []

    # Bit-exact search
    acq = xm.Acquisition(job, code, qi, qq)
    result = acq.run()
    if result["state"] != 3:
        problems.append("bit-exact state %s" % result["state"])
    else:
        error = (result["chips"] - phase + code.length // 2) % code.length - code.length // 2
        if abs(error) > 1 or result["bin"] != 0xFF or result["ns"] != 2:
            problems.append("bit-exact chips %d (error %d) bin %d Ns %d" % (
                result["chips"], error, result["bin"], result["ns"]))

    # Coherent fold: the fused peak is P times that of one window, so its power is P^2 times
    d = (acq.bases[0] - phase) % n
    peaks, exps = acq.cell(acq.spectra(word), acq.bases[0])
    strength = max(val * 4.0 ** exps[c] for c, pos, val, _ in peaks if c == 0 and pos % n == d)
    one = dict(job, log2p=0)
    single = xm.Acquisition(one, code, qi, qq)
    spectra = single.spectra(word)
    peaks, exps = single.cell(spectra, acq.bases[0])
    reference = max(val * 4.0 ** exps[c] for c, pos, val, _ in peaks if c == 0 and pos % n == d)
    gain = strength / reference
    if not 0.8 * p * p <= gain <= 1.25 * p * p:
        problems.append("bit-exact fused peak power %.2f times one window, expected %d" % (gain, p * p))

    # Floating-point search over the same bins
    fjob = {"n": n, "folds": folds, "k": k, "p": p, "nth": 2, "window_start": window, "span": job["span"],
            "step": job["step"], "excl": job["excl"], "conf": 0.5 * xf.td_metric(
                xf.wipe(x, cycles), code, phase, n, k, 0, p)}
    bins = []
    for b in xm.bin_order(job["bins"]):
        w = (job["center_fcw"] + b * job["step_fcw"]) & xm.MASK32
        bins.append((b, (w / 2.0 ** 32 + 0.5) % 1.0 - 0.5))
    found = xf.search(x, code, fjob, bins)
    if found is None:
        problems.append("float not detected")
    else:
        error = (found["phase"] - phase + code.length // 2) % code.length - code.length // 2
        if abs(error) > 1 or found["ns"] != 2:
            problems.append("float phase %d (error %d) Ns %d" % (found["phase"], error, found["ns"]))

    # Float fused peak: strongest in the signal's bin, P times one window there
    replica = xf.replica_spectrum(code, acq.bases[0], n, folds)
    fused = {}
    for b, fcw in bins:
        y = xf.correlate(xf.split_blocks(xf.wipe(x, fcw), n, k, p), replica)
        fused[b] = max(abs(y[0][d]), abs(y[0][d + n]))
    strongest = max(fused, key=fused.get)
    expected = p * n * k * AMPLITUDE
    if strongest != -1 or not 0.9 * expected <= fused[-1] <= 1.1 * expected:
        problems.append("float fused peak strongest in bin %d, %.0f in bin -1, expected %.0f" % (
            strongest, fused[-1], expected))
    print("%s: %s" % (label, "; ".join(problems) if problems else "detected at the right phase and bin"),
          flush=True)
    failures.extend(label + ": " + text for text in problems)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="only the first two configurations")
    options = parser.parse_args()
    failures = []
    check_layout(failures)
    check_rejections(failures)
    check_rate(failures)
    check_decision(failures)
    check_transition(failures)
    for config in CONFIGS[:2] if options.quick else CONFIGS:
        for at_end in (False, True):
            check_detection(*config, at_end, failures)
    print("%d failures" % len(failures))
    for text in failures:
        print("FAIL " + text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
