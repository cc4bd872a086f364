#!/usr/bin/env python3
"""Write stimulus and expected results of a top-level acquisition test"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from xt_code import CodeConfig  # noqa: E402
from xt_ingress import capture_time, requantize  # noqa: E402
from xt_model import (Acquisition, check_job, coverage, correlate, elapsed, fold_factor, search_rate,  # noqa: E402
                      wipe_stream)
from xt_signal import Segment, SignalConfig, generate, stream, write_stream  # noqa: E402

IDLE = 400
REQUANT = 3
SCALE = 24.0

# Primitive trinomials and pentanomials for random codes: degree -> taps
CODES = {
    7: [1, 7], 9: [4, 9], 10: [3, 10], 11: [2, 11], 15: [1, 15], 17: [3, 17], 18: [7, 18],
    20: [3, 20], 21: [2, 21], 22: [1, 22], 23: [5, 23], 25: [3, 25],
}

# Maximal-length taps for every degree of the specification (each period checked with xt_code)
ALL_CODES = {
    5: [3, 5], 6: [5, 6], 7: [6, 7], 8: [4, 5, 6, 8], 9: [5, 9], 10: [7, 10], 11: [9, 11], 12: [1, 4, 6, 12],
    13: [1, 3, 4, 13], 14: [1, 3, 5, 14], 15: [14, 15], 16: [4, 13, 15, 16], 17: [14, 17], 18: [11, 18],
    19: [1, 2, 6, 19], 20: [17, 20], 21: [19, 21], 22: [21, 22], 23: [18, 23], 24: [17, 22, 23, 24], 25: [22, 25],
}


def parse_plusargs(words):
    args = {}
    for word in words:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            args[key] = value
    return args


def base_job(log2n=12, folds=8, log2k=0, nth=2, log2p=0):
    n = 1 << log2n
    c = coverage(folds, nth, log2n, log2p)
    # The Doppler step of the coherent length P*N*K
    return {"link": 0, "log2n": log2n, "folds": folds, "log2k": log2k, "nth": nth, "handoff": 0,
            "log2p": log2p, "step": c, "win_start": 0, "span": c, "ref_time": 0, "center_fcw": 0,
            "step_fcw": (1 << 32) // (2 * n * (1 << (log2k + log2p))), "bins": 1, "excl": n // 64,
            "peak_thr": 0, "conf_thr": 0, "budget": 0}


class Case:
    """One acquisition scenario and its expected outcome."""

    def __init__(self, name, job, code, phase, snr_db=-10.0, fcw=0.0, noise=True, flips=(), window=0,
                 seed=1, signal=True, carrier_phase=0.7, paths=(), phase_tol=None, conf_share=0.4):
        self.name = name
        self.job = job
        self.code = code
        self.phase = phase
        self.snr_db = snr_db
        self.fcw = fcw
        self.noise = noise
        self.flips = flips
        self.window = window
        self.seed = seed
        self.signal = signal
        self.carrier_phase = carrier_phase
        # Extra paths: (delay in chips after the main path, amplitude ratio, data flip times, sample time
        # range or None); gate limits the main path to a sample time range
        self.paths = tuple(paths)
        self.gate = None
        self.ref_time = 0
        # Largest refined phase error against the injected phase, chips
        self.phase_tol = phase_tol
        self.conf_share = conf_share
        # State that the specification states for the case, checked against the model (None: any)
        self.stated_state = None
        # Samples of the capture slot after the capture, and slots of other links after it
        self.slot_tail = 64
        self.later_slots = ()
        # Abort the first activation this many cycles after its capture end, and resubmit for the next slot
        self.abort_at = None


def one_step_case(name, log2n, folds, nth, d, segment, seed, **kw):
    """A single-step window with the true phase at segment j and position d."""
    code = kw.pop("code", CodeConfig())
    job = base_job(log2n, folds, 0, nth)
    n = 1 << log2n
    window = kw.pop("window", 20000 % code.length)
    base = window + (n if nth <= 3 else 0)
    phase = (base + segment * n - d) % code.length
    return Case(name, job, code, phase, window=window, seed=seed, **kw)


def window_end_case(name, nth, at_end, seed):
    """Noise-free signal at either end of a one-step predicted window."""
    log2n, folds = 10, 8
    n = 1 << log2n
    job = base_job(log2n, folds, 0, nth)
    code = CodeConfig()
    window = 50000
    phase = window if not at_end else window + job["step"] - 1
    return Case(name, job, code, phase, noise=False, window=window, seed=seed)


def poly_case(name, log2k, log2n, folds, nth, d, segment, sub, seed, **kw):
    """Polyphase signal at segment j, position d and sub samples past the chip edge."""
    code = kw.pop("code", CodeConfig())
    job = base_job(log2n, folds, log2k, nth)
    if nth == 1:
        job["peak_thr"] = 2000
    n, k = 1 << log2n, 1 << log2k
    window = kw.pop("window", 20000 % code.length)
    base = window + (n if nth <= 3 else 0)
    phase = (base + segment * n - d) % code.length + sub / float(k)
    return Case(name, job, code, phase, window=window, seed=seed, **kw)


def fold_flip(log2n, log2k, log2p, chan, position):
    """Sample time of a data transition at position m of a channel (phase 0) of the capture."""
    return IDLE + capture_time(chan, position, 0, 1 << log2n, 1 << log2k, 1 << log2p)


def refine_end_case(name, log2k, upper, seed):
    """Two paths one chip apart, the later one flipping sign at the middle of each channel.

    The flipping path cancels in the fused correlation at position N/2, so the
    group leader is the steady path, while the time-domain metric sees the
    flipping path twice as strong one chip away. Refinement then ends at
    offset +K (flipping path later) or -K (earlier).
    """
    log2n, folds, segment = 10, 6, 2
    n, k = 1 << log2n, 1 << log2k
    shift = 1 if upper else -1
    d = n // 2 + shift
    flips = (IDLE + n * k, IDLE + 3 * n * k)
    case = poly_case(name, log2k, log2n, folds, 4, d, segment, 0, seed, snr_db=0.0, conf_share=0.25,
                     phase_tol=0.25)
    # The stronger path is the injected phase that refinement must find
    steady = case.phase
    case.phase = (steady + shift) % case.code.length
    case.paths = ((shift, 0.5, (), None),)
    case.flips = flips
    return case


def agree_case(name, log2k, distance, seed):
    """One path in channel 0 only and a weaker one in channel 1 only, distance chips later.

    All four peaks agree, and Nth = 4 detects, only while the distance is at
    most one position (one chip).
    """
    log2n, folds, segment = 10, 6, 2
    n, k = 1 << log2n, 1 << log2k
    case = poly_case(name, log2k, log2n, folds, 4, 400, segment, 0, seed, snr_db=0.0, conf_share=0.2,
                     phase_tol=0.25)
    case.gate = (IDLE, IDLE + 2 * n * k)
    case.paths = ((-distance, 0.7, (), (IDLE + 2 * n * k, IDLE + 4 * n * k)),)
    return case


def random_full_case(seed, args):
    """Random job over the specification's ranges, with K and Nth taken from the plusargs when given."""
    rng = np.random.default_rng(seed)
    log2k = int(args["log2k"]) if "log2k" in args else int(rng.integers(0, 3))
    nth = int(args["nth"]) if "nth" in args else int(rng.integers(1, 5))
    top = min(13, 14 - log2k)
    if args.get("size") == "large":
        log2n = top
    else:
        log2n = int(rng.integers(10, min(11, top) + 1))
    n, k = 1 << log2n, 1 << log2k
    folds = int(rng.choice([f for f in range(1, 33) if coverage(f, nth, log2n) > 0]))
    # Most codes are longer than twice the folded replica; a quarter take any degree
    if "degree" in args:
        degree = int(args["degree"])
    elif rng.random() < 0.25:
        degree = int(rng.integers(5, 26))
    else:
        degree = int(rng.choice([d for d in ALL_CODES if (1 << (d - 1)) > (folds << (log2n + 1))]))
    taps = sum(1 << (t - 1) for t in ALL_CODES[degree])
    length = int(rng.integers(max(2, 1 << (degree - 1)), 1 << degree))
    code = CodeConfig(taps, degree, int(rng.integers(1, 1 << degree)), length)
    job = base_job(log2n, folds, log2k, nth)
    c = coverage(folds, nth, log2n)
    job["step"] = int(rng.integers(1, c + 1))
    job["span"] = min(code.length, job["step"] * int(rng.integers(1, 4)))
    # Bins log-uniform over 1 to 255, so most jobs stay short
    job["bins"] = min(255, int(2.0 ** rng.uniform(0.0, 8.0)))
    job["center_fcw"] = int(rng.integers(0, 1 << 32))
    job["step_fcw"] = int(rng.integers(1, 1 << 32))
    # Keep the second peak of a clean signal outside the exclusion window (E below N - B)
    job["excl"] = int(rng.choice([0, 1, k, n // 64, int(rng.integers(0, n - n // 64))]))
    job["peak_thr"] = int(rng.integers(1000, 4000)) if nth == 1 or (nth == 2 and rng.random() < 0.5) else 0
    window = int(rng.integers(0, code.length))
    offset = int(rng.integers(0, job["span"]))
    phase = (window + offset) % code.length + float(rng.uniform(0, 1))
    # Keep the signal in one of the first four bins searched, so a detection comes early
    order = [0, 1, -1, 2, -2, 3, -3][:job["bins"]]
    signal_bin = int(rng.choice(order[:4]))
    word = (job["center_fcw"] + signal_bin * job["step_fcw"]) & 0xFFFFFFFF
    cycles = word / 2.0 ** 32
    cycles = cycles - 1.0 if cycles >= 0.5 else cycles
    cycles += float(rng.uniform(-0.1, 0.1)) / (2 * n * k)
    flips = (IDLE + int(rng.integers(0, 4 * n * k)),) if nth <= 2 and rng.random() < 0.3 else ()
    snr = float(rng.uniform(-3.0, 3.0))
    name = "random_k%d_nth%d_%d" % (k, nth, seed)
    case = Case(name, job, code, phase, snr_db=snr, fcw=cycles, window=window, seed=seed, flips=flips,
                carrier_phase=float(rng.uniform(0, 2 * np.pi)))
    # Reference time before or after the capture, anywhere in the 48-bit sample count
    case.ref_time = int(rng.choice([0, int(rng.integers(0, IDLE)), int(rng.integers(0, 1 << 48))]))
    return case


def random_case(seed):
    rng = np.random.default_rng(seed)
    log2n = int(rng.integers(10, 12))
    nth = int(rng.integers(1, 5))
    folds = int(rng.integers(5 if nth == 4 else 3, 13))
    degree = int(rng.choice([d for d in CODES if (1 << (d - 1)) > (folds << (log2n + 1))]))
    taps = sum(1 << (t - 1) for t in CODES[degree])
    length = int(rng.integers(1 << (degree - 1), 1 << degree))
    code = CodeConfig(taps, degree, int(rng.integers(1, 1 << degree)), length)
    job = base_job(log2n, folds, 0, nth)
    n = 1 << log2n
    c = coverage(folds, nth, log2n)
    job["step"] = int(rng.integers(c // 2, c + 1))
    job["span"] = min(code.length, job["step"] * int(rng.integers(1, 4)))
    job["bins"] = int(rng.integers(1, 4))
    if nth == 1:
        job["peak_thr"] = 3000
    window = int(rng.integers(0, code.length))
    offset = int(rng.integers(0, job["span"]))
    phase = (window + offset) % code.length
    bins = [0, 1, -1, 2, -2][:job["bins"]]
    signal_bin = int(rng.choice(bins))
    fcw = signal_bin * job["step_fcw"] / 2.0 ** 32
    return Case("random_%d" % seed, job, code, phase, snr_db=-3.0, fcw=fcw, window=window, seed=seed)


def build_case(name, seed, args):
    if name == "worked":
        return one_step_case(name, 12, 8, 2, 200, 2, seed)
    if name == "clean":
        return one_step_case(name, 10, 6, 4, 300, 1, seed, noise=False)
    if name == "k_one":
        return one_step_case(name, 10, 6, 2, 1, 2, seed, snr_db=-3.0)
    if name == "k_n":
        return one_step_case(name, 10, 6, 2, 0, 2, seed, snr_db=-3.0)
    if name == "relpos_zero":
        return one_step_case(name, 10, 3, 2, 0, 0, seed, snr_db=0.0)
    if name == "fold_wrap":
        code = CodeConfig()
        return one_step_case(name, 10, 8, 2, 77, 3, seed, snr_db=-3.0, code=code, window=code.length - 3000)
    if name == "data_flip_mid":
        n = 1024
        return one_step_case(name, 10, 6, 2, 500, 1, seed, snr_db=0.0, flips=(IDLE + 3 * n,))
    if name == "data_flip_sub":
        n = 1024
        return one_step_case(name, 10, 6, 2, 500, 1, seed, snr_db=0.0, flips=(IDLE + 2 * n + 300,))
    if name.startswith("window_"):
        nth = int(name[len("window_nth")])
        return window_end_case(name, nth, name.endswith("end"), seed)
    if name == "noise_nth1":
        job = base_job(10, 6, 0, 1)
        job["peak_thr"] = int(args.get("peak_thr", "4000"))
        job["span"] = 4 * job["step"]
        job["bins"] = 2
        return Case(name, job, CodeConfig(), 0, signal=False, seed=seed)
    if name == "false_alarm":
        job = base_job(10, 6, 0, 1)
        job["peak_thr"] = int(args.get("peak_thr", "1800"))
        job["span"] = 3 * job["step"]
        window = 30000
        phase = window + 2 * job["step"] + 100
        return Case(name, job, CodeConfig(), phase, snr_db=-3.0, window=window, seed=seed)
    if name == "rate_nth2" or name == "rate_nth4":
        nth = 2 if name.endswith("2") else 4
        job = base_job(12, 10, 0, nth)
        job["span"] = 131071
        job["bins"] = int(args.get("bins", "4"))
        job["conf_thr"] = 0xFFFFFFFF
        return Case(name, job, CodeConfig(), 0, signal=False, seed=seed)
    if name == "f1":
        # One fold has coverage only at Nth = 1, one step of N
        return poly_case(name, 0, 10, 1, 1, 300, 0, 0, seed, snr_db=0.0)
    if name == "f32":
        # Largest fold, a step of 30N, signal in segment 15
        return poly_case(name, 0, 10, 32, 2, 300, 15, 0, seed, snr_db=-3.0)
    if name == "random":
        return random_case(seed)
    if name == "random_full":
        return random_full_case(seed, args)
    if name.startswith("k2_") or name.startswith("k4_"):
        return build_poly_case(name, seed)
    if name.startswith("fold_"):
        return build_fold_case(name, seed, args)
    raise SystemExit("unknown case " + name)


def build_poly_case(name, seed):
    """Polyphase cases: k2_ or k4_ followed by the scenario."""
    log2k = 1 if name.startswith("k2_") else 2
    k = 1 << log2k
    what = name[3:]
    if what == "aligned":
        return poly_case(name, log2k, 10, 6, 2, 300, 1, 0, seed, snr_db=-6.0, phase_tol=0.25)
    if what == "split":
        # One sample past the chip edge at Nth = 4: the fused peaks fall on neighbouring positions
        return poly_case(name, log2k, 10, 6, 4, 300, 1, 1, seed, snr_db=-3.0, phase_tol=0.25)
    if what.startswith("offset_"):
        sub = int(what[len("offset_"):])
        return poly_case(name, log2k, 10, 6, 4, 411, 2, sub, seed, snr_db=-3.0, phase_tol=0.25)
    if what.startswith("nth"):
        # Signal in the second step and in bin -1 of a three-step, three-bin search
        nth = int(what[3:])
        case = poly_case(name, log2k, 10, 7, nth, 123, 3, k - 1, seed, snr_db=-6.0, phase_tol=0.25)
        job = case.job
        job["span"] = 3 * job["step"]
        job["bins"] = 3
        case.phase = (case.phase + job["step"]) % case.code.length
        case.fcw = -job["step_fcw"] / 2.0 ** 32
        return case
    if what == "refine_low" or what == "refine_high":
        return refine_end_case(name, log2k, what.endswith("high"), seed)
    if what.startswith("agree_"):
        return agree_case(name, log2k, int(what[len("agree_"):]), seed)
    if what == "large":
        # K*N = 16,384
        log2n = 14 - log2k
        return poly_case(name, log2k, log2n, 8, 2, 1000, 2, k // 2, seed, snr_db=-10.0, phase_tol=0.25)
    raise SystemExit("unknown case " + name)


def fold_case(name, log2p, log2k, log2n, folds, nth, d, segment, sub, seed, **kw):
    """Folded input at segment j, position d and sub samples past the chip edge, one step and one bin."""
    code = kw.pop("code", CodeConfig())
    job = base_job(log2n, folds, log2k, nth, log2p)
    if nth == 1:
        job["peak_thr"] = 2000
    n, k = 1 << log2n, 1 << log2k
    window = kw.pop("window", 20000 % code.length)
    phase = (window + n + segment * n - d) % code.length + sub / float(k)
    return Case(name, job, code, phase, window=window, seed=seed, **kw)


def build_fold_case(name, seed, args):
    """Input folding cases, named fold_ followed by the scenario."""
    what = name[len("fold_"):]
    log2p = int(args.get("log2p", "1"))
    if what == "detect":
        # N = 4,096, F = 16, Nth = 2 at the SNR of the plusargs; the same signal at every P
        return fold_case(name, log2p, 0, 12, 16, 2, 1234, 3, 0, seed, snr_db=float(args.get("snr", "-13")),
                         phase_tol=0.25)
    if what == "k2":
        return fold_case(name, log2p, 1, 10, 8, 2, 300, 1, 1, seed, snr_db=-6.0, phase_tol=0.25)
    if what == "nkp16384":
        # N*K*P = 16,384: N = 4,096 and K = 2 at P = 2, N = 4,096 and K = 1 at P = 4
        log2k = 2 - log2p
        folds = 6 if log2p == 1 else 10
        return fold_case(name, log2p, log2k, 12, folds, 2, 1000, 1, (1 << log2k) // 2, seed, snr_db=-10.0,
                         phase_tol=0.25)
    if what == "k_one":
        return fold_case(name, log2p, 0, 10, 4 + 2 * (1 << log2p), 2, 1, 2, 0, seed, snr_db=-3.0)
    if what == "k_n":
        return fold_case(name, log2p, 0, 10, 4 + 2 * (1 << log2p), 2, 0, 2, 0, seed, snr_db=-3.0)
    if what == "relpos_zero":
        # The smallest F with coverage at P: one step of N, true phase at segment 0 with d = 0
        return fold_case(name, log2p, 0, 10, 2 * (1 << log2p) + 1, 2, 0, 0, 0, seed, snr_db=0.0)
    if what == "code_end":
        # Replica and capture both cross the end of the code
        code = CodeConfig()
        return fold_case(name, log2p, 0, 10, 8, 2, 77, 3, 0, seed, snr_db=-3.0, code=code,
                         window=code.length - 3000)
    if what == "slot_end":
        # The slot ends while the capture is searched, and another link's slot follows during the search
        case = fold_case(name, log2p, 0, 10, 8, 2, 300, 1, 0, seed, snr_db=-3.0)
        case.slot_tail = 1500
        case.later_slots = ((200, 5, 3000),)
        return case
    if what == "data_flip":
        # Sign change at channel-1 sample N + d with d = N/2: no peak in channel 1 at P = 2, a detection at P = 1
        n = 1 << 10
        case = fold_case(name, log2p, 0, 10, 8, 2, n // 2, 1, 0, seed, snr_db=0.0,
                         flips=(fold_flip(10, 0, log2p, 0, n + n // 2),))
        case.stated_state = 4 if log2p > 0 else 3
        return case
    if what == "abort_resume":
        # Abort in the search of the first slot, then the same job again for the next slot, whose window
        # the sequencer moves by the time elapsed since the reference time
        case = fold_case(name, log2p, 0, 10, 8, 2, 300, 2, 0, seed, snr_db=-3.0)
        case.job["span"] = 3 * case.job["step"]
        case.job["bins"] = 2
        case.phase = (case.phase + case.job["step"]) % case.code.length
        case.abort_at = int(args.get("abort_at", "3000"))
        case.ref_time = 150
        return case
    if what == "rate":
        # Search rate at N = 4,096, F = 10, K = 1, Nth = 2, full code, noise only
        job = base_job(12, 10, 0, 2, log2p)
        job["span"] = 131071
        job["bins"] = int(args.get("bins", "1"))
        job["conf_thr"] = 0xFFFFFFFF
        # No peak passes the largest threshold, so no noise cell costs a verification in the count. Noise
        # alone makes candidates often at P above 1, and each adds a verification to its bin.
        job["peak_thr"] = 0xFFFF
        return Case(name, job, CodeConfig(), 0, signal=False, seed=seed)
    raise SystemExit("unknown case " + name)


def add_paths(case, beats, start, count):
    """Replace the slot samples by the sum of every path and new noise."""
    k = 1 << case.job["log2k"]
    snr = 10.0 ** (case.snr_db / 10.0)
    total = 2.0 * SCALE ** 2
    amp = np.sqrt(total * snr / (1.0 + snr))
    sigma = np.sqrt(total / (1.0 + snr))
    main_phase = case.phase - start / k
    paths = ((0.0, 1.0, case.flips, case.gate),) + case.paths
    x = np.zeros(count, dtype=complex)
    t = np.arange(start, start + count)
    for delay, ratio, flips, gate in paths:
        sig = SignalConfig(case.code, k, case.snr_db, (main_phase - delay) % case.code.length, case.fcw,
                           case.carrier_phase, flips, SCALE, case.seed, False, amp * ratio)
        part = generate(sig, count, start)[0]
        if gate is not None:
            part[(t < gate[0]) | (t >= gate[1])] = 0.0
        x += part
    rng = np.random.default_rng(case.seed + 7)
    x += (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma / np.sqrt(2.0)
    beats["i8"][start:start + count] = np.clip(np.round(x.real), -128, 127)
    beats["q8"][start:start + count] = np.clip(np.round(x.imag), -128, 127)


def expected_conf(case, qi, qq):
    """Confirmation threshold well above the wrong-phase metric and below the true one."""
    job = case.job
    n, k, p = 1 << job["log2n"], 1 << job["log2k"], fold_factor(job)
    di, dq = wipe_stream(qi, qq, 0, n, k, p)
    sigma = float(np.sqrt(np.mean(di.astype(float) ** 2 + dq.astype(float) ** 2) / 2.0))
    # The metric sums 2(P+1) sub-block magnitudes, four at P = 1
    noise = 5.0 * np.sqrt(n * k) * sigma * ((1 << job.get("log2p", 0)) + 1) / 2.0
    if not case.signal:
        return int(job["conf_thr"] or 9 * noise)
    true_metric = correlate(*wipe_stream(qi, qq, int(round(case.fcw * 2 ** 32)) & 0xFFFFFFFF, n, k, p), case.code,
                            int(np.floor(case.phase)), 0, n, k, p)
    return int(max(4.5 * noise, case.conf_share * true_metric))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options, rest = parser.parse_known_args()
    args = parse_plusargs(rest)
    if args.get("case", "").startswith("exc_"):
        import gen_excise
        return gen_excise.main(args["case"], options.seed, args, options.out)
    if args.get("test", "acq") not in ("acq", "acq_reset", "acq_rate_fold", "acq_abort_resume"):
        return 0
    case = build_case(args.get("case", "worked"), options.seed, args)
    job = case.job
    n, k = 1 << job["log2n"], 1 << job["log2k"]
    log2p = job.get("log2p", 0)
    capture_len = 2 * ((1 << log2p) + 1) * n * k
    cap_time = IDLE
    # Move the window back from the capture time to the reference time
    job["ref_time"] = case.ref_time
    e = elapsed(cap_time, case.ref_time)
    moved = abs(e) >> job["log2k"]
    job["win_start"] = (case.window - (moved if e >= 0 else -moved)) % case.code.length
    sig = SignalConfig(case.code, k, case.snr_db, (case.phase - cap_time / k) % case.code.length, case.fcw,
                       case.carrier_phase, case.flips, SCALE, case.seed, case.noise)
    segments = [Segment(IDLE, 0, False), Segment(capture_len + case.slot_tail, job["link"], True, True)]
    for gap, link, length in case.later_slots:
        segments += [Segment(gap, 0, False), Segment(length, link, True, True)]
    starts = [IDLE]
    if case.abort_at is not None:
        # A second slot of the link for the resubmitted job, after the abort
        segments.append(Segment(case.abort_at + 40 * n * k, 0, False))
        starts.append(sum(seg.length for seg in segments))
        segments.append(Segment(capture_len + case.slot_tail, job["link"], True, True))
    segments.append(Segment(32, 0, False))
    beats = stream(segments, {job["link"]: sig} if case.signal else {}, 0)
    if case.paths:
        add_paths(case, beats, IDLE, capture_len + case.slot_tail)
    if not case.signal:
        rng = np.random.default_rng(case.seed)
        beats["i8"][:] = np.clip(np.round(rng.standard_normal(len(beats["i8"])) * SCALE), -128, 127)
        beats["q8"][:] = np.clip(np.round(rng.standard_normal(len(beats["q8"])) * SCALE), -128, 127)
    # The model searches the capture whose result the test checks, the last one, where the code has moved on
    cap_time = starts[-1]
    case.phase = (case.phase + (cap_time - IDLE) / k) % case.code.length
    qi, _ = requantize(beats["i8"][cap_time:cap_time + capture_len], REQUANT)
    qq, _ = requantize(beats["q8"][cap_time:cap_time + capture_len], REQUANT)
    if job["conf_thr"] == 0:
        job["conf_thr"] = expected_conf(case, qi, qq)
    reason = check_job(job, case.code)
    print("case %s seed %d: N %d F %d K %d P %d Nth %d L %d step %d span %d bins %d phase %d reason %d" % (
        case.name, options.seed, n, job["folds"], k, 1 << log2p, job["nth"], case.code.length, job["step"],
        job["span"], job["bins"], case.phase, reason))
    print("job: ref_time %d win_start %d, taps 0x%x degree %d excl %d peak_thr %d center_fcw 0x%08x step_fcw 0x%08x conf_thr %d; "
          "signal: %.1f dB, %.6f cycles per sample, flips %s" % (
              job["ref_time"], job["win_start"], case.code.taps, case.code.degree, job["excl"], job["peak_thr"], job["center_fcw"], job["step_fcw"],
              job["conf_thr"], case.snr_db, case.fcw, list(case.flips)))
    if reason == 0:
        rate = search_rate(job, case.code)
        print("model: %d steps, replica %s (%d slots), %d cycles and %d chips per bin" % (
            rate["steps"], "kept" if rate["kept"] else "recomputed", rate["slots"], rate["cycles"], rate["chips"]))
    acq = Acquisition(job, case.code, qi, qq, cap_time)
    if reason != 0 and job.get("log2p", 0) > 0:
        # A fold factor outside its rules has no defined search
        result = {"state": 7, "visited": 0}
    else:
        result = acq.run()
    # Print the peaks of every candidate cell as channel, position and pass flag
    for cell in acq.cells:
        if cell["candidate"]:
            print("model: candidate cell bin %d step %d, peaks %s" % (
                cell["bin"], cell["step"], [(p[0], p[1], int(p[3])) for p in cell["peaks"]]))
    false_alarms = sum(1 for c in acq.cells if "verify" in c and not c["verify"]["confirmed"])
    if case.stated_state is not None and reason == 0 and result["state"] != case.stated_state:
        raise SystemExit("model: state %s, but the specification states %d for this case" % (
            result["state"], case.stated_state))
    print("model: state %s after %d cells, %d false alarms, %s" % (result["state"], result["visited"], false_alarms,
                                                                   {k2: v for k2, v in result.items()}))
    length = case.code.length
    true256 = int(round(case.phase * 256)) % (256 * length)
    if result["state"] == 3:
        got = result["chips"] * 256 + result["frac"]
        error = (got - true256 + 128 * length) % (256 * length) - 128 * length
        print("model: refined phase %.4f chips at offset %d, injected %.4f, error %+.4f chips" % (
            got / 256.0, result["offset"], case.phase, error / 256.0))
    os.makedirs(options.out, exist_ok=True)
    write_stream(os.path.join(options.out, "stream.hex"), beats)
    link = job["link"]
    writes = [(0x100 + 16 * link + 0, case.code.taps), (0x100 + 16 * link + 4, case.code.degree),
              (0x100 + 16 * link + 8, case.code.init), (0x100 + 16 * link + 12, case.code.length),
              (0x010, REQUANT),
              (0x200, link | (job["log2n"] << 4) | (job["folds"] << 8) | (job["log2k"] << 16) | (job["nth"] << 20)
               | (job["handoff"] << 24) | (log2p << 25)),
              (0x204, job["step"]), (0x208, job["win_start"]), (0x20C, job["span"]),
              (0x210, job["ref_time"] & 0xFFFFFFFF), (0x214, job["ref_time"] >> 32),
              (0x218, job["center_fcw"]), (0x21C, job["step_fcw"]), (0x220, job["bins"]), (0x224, job["excl"]),
              (0x228, job["peak_thr"]), (0x22C, job["conf_thr"]), (0x230, job["budget"])]
    with open(os.path.join(options.out, "job.txt"), "w") as handle:
        for addr, data in writes:
            handle.write("%03x %08x\n" % (addr, data & 0xFFFFFFFF))
    state = result["state"] if result["state"] is not None else 0
    fields = {"reason": reason, "link": link, "state": state, "cap_time": cap_time,
              "chips": result.get("chips", 0), "frac": result.get("frac", 0), "bin": result.get("bin", 0),
              "fcw": result.get("fcw", 0), "segment": result.get("segment", 0) & 0xFF, "ns": result.get("ns", 0),
              "metric": result.get("metric", 0), "cells": result["visited"], "false_alarms": false_alarms,
              "true_chips": int(np.floor(case.phase)) % case.code.length, "signal": int(case.signal),
              "n": n, "log2p": log2p, "capture_end": cap_time + capture_len, "true_phase256": true256, "length": length,
              "offset": result.get("offset", 0)}
    if case.phase_tol is not None:
        fields["phase_tol256"] = int(case.phase_tol * 256)
    if case.abort_at is not None:
        fields["abort_at"] = case.abort_at
        fields["first_capture_end"] = starts[0] + capture_len
    if case.name == "fold_rate":
        # Steps, replica slots and cycles per bin of the model's schedule, (2KP + 2S)*N kept, (2KP + 3S)*N not
        rate = search_rate(job, case.code)
        fields["kept"] = int(rate["kept"])
        fields["steps"] = rate["steps"]
        fields["bin_cycles"] = rate["cycles"]
        fields["bin_chips"] = rate["chips"]
        fields["capture_len"] = capture_len
    if case.name.startswith("rate_") and (job["bins"] > 1 or job["nth"] <= 3):
        # The activation counter includes the capture of 4*N*K samples at one per cycle
        fields["cycle_limit"] = 64000 * job["bins"] + capture_len
    with open(os.path.join(options.out, "expected.txt"), "w") as handle:
        for key, value in fields.items():
            handle.write("%s %d\n" % (key, value))
    return 0


if __name__ == "__main__":
    sys.exit(main())
