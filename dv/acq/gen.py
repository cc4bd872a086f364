#!/usr/bin/env python3
"""Stimulus and expected results of the end-to-end acquisition tests"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from xt_code import CodeConfig, code_signs  # noqa: E402
from xt_ingress import requantize  # noqa: E402
import xt_float  # noqa: E402
from xt_model import Acquisition, bin_order, check_job, correlate, coverage, wipe_stream  # noqa: E402

IDLE = 400
TAIL = 64
GAP = 32
REQUANT = 3
SCALE = 24.0
MASK32 = (1 << 32) - 1

# Primitive polynomials for random codes: degree -> taps
CODES = {
    7: [1, 7], 9: [4, 9], 10: [3, 10], 11: [2, 11], 15: [1, 15], 17: [3, 17], 18: [7, 18],
    20: [3, 20], 21: [2, 21], 22: [1, 22], 23: [5, 23], 25: [3, 25],
}


def parse_plusargs(words):
    args = {}
    for word in words:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            args[key] = value
    return args


def make_job(log2n, folds, nth, link=0):
    n = 1 << log2n
    c = coverage(folds, nth, log2n)
    return {"link": link, "log2n": log2n, "folds": folds, "log2k": 0, "nth": nth, "handoff": 0,
            "step": c, "win_start": 0, "span": c, "ref_time": 0, "center_fcw": 0,
            "step_fcw": (1 << 32) // (2 * n), "bins": 1, "excl": n // 64, "peak_thr": 0, "conf_thr": 0,
            "budget": 0}


class Signal:
    """One code signal: phase in chips at the capture start, bin, amplitude and data flips."""

    def __init__(self, phase, bin_value=0, amplitude=1.0, flips=(), carrier_phase=0.7):
        self.phase = phase
        self.bin_value = bin_value
        self.amplitude = amplitude
        self.flips = tuple(flips)
        self.carrier_phase = carrier_phase


class JobCase:
    """One job: its fields, code, window, the signals in its slot and the noise."""

    def __init__(self, job, code, window, signals=(), snr_db=None, seed=1, conf="auto"):
        self.job = job
        self.code = code
        self.window = window
        self.signals = list(signals)
        self.snr_db = snr_db
        self.seed = seed
        self.conf = conf


def phase_of(window, n, nth, segment, k):
    """True phase p + j*N - k for the first step's base p; k from 1 to N."""
    base = window + (n if nth <= 3 else 0)
    return base + segment * n - k


def one_step(log2n, folds, nth, segment, k, window=20000, code=None, snr_db=None, seed=1, bin_value=0,
             bins=1, flips=(), link=0):
    code = code or CodeConfig()
    job = make_job(log2n, folds, nth, link)
    job["bins"] = bins
    n = 1 << log2n
    phase = phase_of(window, n, nth, segment, k) % code.length
    return JobCase(job, code, window % code.length, [Signal(phase, bin_value, flips=flips)], snr_db, seed)


def window_ends(nth, seed):
    log2n, folds = 10, 8
    code = CodeConfig()
    out = []
    for at_end in (False, True):
        job = make_job(log2n, folds, nth)
        window = 50000
        phase = window + (job["span"] - 1 if at_end else 0)
        out.append(JobCase(job, code, window, [Signal(phase)], None, seed + at_end))
    return out


def false_alarm(seed):
    """A weak decoy in step 0 that clears the peak test and fails confirmation, then the signal in step 2."""
    log2n, folds, nth = 10, 4, 2
    n = 1 << log2n
    job = make_job(log2n, folds, nth)
    job["span"] = 3 * job["step"]
    window = 30000
    decoy = phase_of(window, n, nth, 1, 300)
    real = phase_of(window, n, nth, 2 * (folds - 2) + 1, 700)
    case = JobCase(job, CodeConfig(), window, [Signal(real, 0, 1.0), Signal(decoy, 0, 0.45, carrier_phase=2.1)],
                   None, seed, conf="between")
    return [case]


def noise_nth1(seed, args):
    job = make_job(10, 6, 1)
    job["peak_thr"] = int(args.get("peak_thr", "2400"))
    job["span"] = 2 * job["step"]
    job["bins"] = 3
    return [JobCase(job, CodeConfig(), 70000, [], 10.0, seed, conf="noise")]


def search_rate(nth, seed, args):
    out = []
    # With +exc=1 the same two jobs run again with excision on
    for excise in ((0, 1) if args.get("exc") == "1" else (None,)):
        for bins in (1, int(args.get("bins", "3"))):
            job = make_job(12, 10, nth)
            job["span"] = 131071
            job["bins"] = bins
            job["conf_thr"] = MASK32
            if excise is not None:
                job["excise"] = excise
                job["exc_thr"] = 0x60
            out.append(JobCase(job, CodeConfig(), 0, [], 10.0, seed + bins, conf="fixed"))
    return out


def random_job(seed, force_bins=0):
    rng = np.random.default_rng(seed)
    log2n = int(rng.integers(10, 12))
    nth = int(rng.integers(1, 5))
    folds = int(rng.integers(5 if nth == 4 else 3, 11))
    n = 1 << log2n
    degree = int(rng.choice([d for d in CODES if (1 << (d - 1)) > (folds << (log2n + 2))]))
    taps = sum(1 << (t - 1) for t in CODES[degree])
    length = int(rng.integers(1 << (degree - 1), 1 << degree))
    code = CodeConfig(taps, degree, int(rng.integers(1, 1 << degree)), length)
    job = make_job(log2n, folds, nth, int(rng.integers(0, 8)))
    c = coverage(folds, nth, log2n)
    job["step"] = int(rng.integers(max(1, c // 2), c + 1))
    job["span"] = min(code.length, job["step"] * int(rng.integers(1, 3)))
    job["bins"] = int(rng.integers(1, 3))
    if force_bins:
        job["bins"] = force_bins
    job["excl"] = int(rng.integers(0, n // 16))
    if nth == 1:
        job["peak_thr"] = 3000
    window = int(rng.integers(0, code.length))
    offset = int(rng.integers(0, job["span"]))
    phase = (window + offset) % code.length + float(rng.integers(0, 4)) / 4.0
    bin_value = int(rng.choice(bin_order(job["bins"])))
    snr = float(rng.choice([-3.0, 0.0, 3.0]))
    return JobCase(job, code, window, [Signal(phase, bin_value)], snr, seed)


def custom_job(seed, args):
    """A job from plusargs, for reproducing a case in isolation."""
    value = lambda key, default: int(args.get(key, default), 0)
    code = CodeConfig(value("taps", "0x10004"), value("degree", "17"), value("init", "0x1FFFF"),
                      value("length", "131071"))
    job = make_job(value("log2n", "10"), value("folds", "6"), value("nth", "2"), value("link", "0"))
    for key in ("step", "span", "bins", "excl", "peak_thr", "conf_thr"):
        if key in args:
            job[key] = value(key, "0")
    window = value("window", "20000")
    snr = float(args["snr"]) if "snr" in args else None
    signals = []
    if "offset" in args:
        signals.append(Signal((window + float(args["offset"])) % code.length, value("bin", "0")))
    return JobCase(job, code, window, signals, snr if signals else (snr or 10.0), seed,
                   conf="fixed" if "conf_thr" in args else ("auto" if signals else "noise"))


def build(name, seed, args):
    if name == "clean_smoke":
        return [one_step(10, 4, 2, 0, 300, seed=seed)]
    if name == "worked_case":
        return [one_step(12, 8, 2, 2, 200, snr_db=-10.0, seed=seed)]
    if name == "k_edges":
        n = 1024
        return [one_step(10, 6, 2, 2, 1, seed=seed), one_step(10, 6, 2, 2, n, seed=seed + 1)]
    if name == "fold_wrap":
        code = CodeConfig()
        return [one_step(10, 8, 2, 3, 77, window=code.length - 3000, code=code, snr_db=0.0, seed=seed)]
    if name == "relpos0":
        return [one_step(10, 3, 2, 0, 40, seed=seed)]
    if name == "data_transition":
        n = 1024
        return [one_step(10, 6, 2, 1, 500, snr_db=0.0, seed=seed, flips=(3 * n,)),
                one_step(10, 6, 2, 1, 500, snr_db=0.0, seed=seed + 1, flips=(2 * n + 300,))]
    if name.startswith("window_ends_nth"):
        return window_ends(int(name[-1]), seed)
    if name == "false_alarm_then_detect":
        return false_alarm(seed)
    if name == "noise_nth1":
        return noise_nth1(seed, args)
    if name.startswith("search_rate_nth"):
        return search_rate(int(name[-1]), seed, args)
    if name == "custom":
        return [custom_job(seed, args)]
    if name == "random":
        return [random_job(seed * 7919 + draw, int(args.get("bins", "0"))) for draw in range(int(args.get("jobs", "2")))]
    raise SystemExit("unknown case " + name)


def slot_samples(case, count, start_time, cap_time):
    """8-bit I and Q of a slot whose first sample has sample time cap_time."""
    t = np.arange(count, dtype=np.float64)
    x = np.zeros(count, dtype=np.complex128)
    n = 1 << case.job["log2n"]
    signs = code_signs(case.code).astype(np.float64)
    power = 0.0
    for sig in case.signals:
        position = sig.phase + t
        chip = np.floor(position).astype(np.int64)
        weight = np.minimum(1.0, chip + 1 - position)
        code = weight * signs[np.mod(chip, case.code.length)] + (1 - weight) * signs[
            np.mod(chip + 1, case.code.length)]
        data = np.ones(count)
        for flip in sig.flips:
            data[t >= flip] *= -1.0
        fcw = sig.bin_value * case.job["step_fcw"] / 2.0 ** 32
        carrier = np.exp(1j * (2 * np.pi * fcw * (t + cap_time) + sig.carrier_phase))
        x += SCALE * sig.amplitude * data * code * carrier
        power = max(power, (SCALE * sig.amplitude) ** 2)
    if case.snr_db is not None:
        rng = np.random.default_rng(case.seed)
        if power == 0.0:
            sigma = SCALE * np.sqrt(2.0)
        else:
            sigma = np.sqrt(power / 10.0 ** (case.snr_db / 10.0))
        x += (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma / np.sqrt(2.0)
    i8 = np.clip(np.round(x.real), -128, 127).astype(np.int64)
    q8 = np.clip(np.round(x.imag), -128, 127).astype(np.int64)
    return i8, q8


def set_conf(case, qi, qq):
    """Confirmation threshold from the injected signals, in wipe output units."""
    job = case.job
    n = 1 << job["log2n"]
    if case.conf == "fixed":
        return
    di, dq = wipe_stream(qi, qq, 0, n, 1)
    noise = 8.0 * np.sqrt(n) * float(np.sqrt(np.mean(di.astype(float) ** 2 + dq.astype(float) ** 2)))
    metrics = []
    for sig in case.signals:
        word = (sig.bin_value * job["step_fcw"]) & MASK32
        metrics.append(correlate(*wipe_stream(qi, qq, word, n, 1), case.code,
                                 int(np.floor(sig.phase)) % case.code.length, 0, n, 1))
    if case.conf == "noise":
        job["conf_thr"] = int(4 * noise)
    elif case.conf == "between":
        job["conf_thr"] = int((metrics[0] + metrics[1]) / 2)
    else:
        job["conf_thr"] = int(max(2.5 * noise, 0.4 * metrics[0]))


def float_detect(case, x_float, cap_bins):
    """Float model search: (detected, bin, phase)."""
    job = case.job
    n = 1 << job["log2n"]
    fjob = {"n": n, "folds": job["folds"], "k": 1, "nth": job["nth"], "window_start": case.window,
            "span": job["span"], "step": job["step"], "excl": job["excl"], "threshold": job["peak_thr"],
            "conf": job["conf_thr"] / float(1 << (11 - REQUANT))}
    found = xt_float.search(x_float, case.code, fjob, cap_bins)
    return found


def register_writes(case, cap_time):
    job = case.job
    link = job["link"]
    code = case.code
    job["ref_time"] = cap_time - 1000 if cap_time >= 1000 else 0
    job["win_start"] = (case.window - (cap_time - job["ref_time"])) % code.length
    ctrl = (link | (job["log2n"] << 4) | (job["folds"] << 8) | (job["log2k"] << 16) | (job["nth"] << 20)
            | (job["handoff"] << 24))
    return [(0x100 + 16 * link + 0, code.taps), (0x100 + 16 * link + 4, code.degree),
            (0x100 + 16 * link + 8, code.init), (0x100 + 16 * link + 12, code.length),
            (0x010, REQUANT), (0x200, ctrl), (0x204, job["step"]), (0x208, job["win_start"]),
            (0x20C, job["span"]), (0x210, job["ref_time"] & MASK32), (0x214, job["ref_time"] >> 32),
            (0x218, job["center_fcw"]), (0x21C, job["step_fcw"]), (0x220, job["bins"]), (0x224, job["excl"]),
            (0x228, job["peak_thr"]), (0x22C, job["conf_thr"]), (0x230, job["budget"])] + (
                [(0x23C, job["excise"] | (job["exc_thr"] << 8))] if "excise" in job else [])


def truth_tolerance(case):
    """Allowed phase error against the injected phase, 1/256 chip."""
    if case.snr_db is None:
        return 16
    return 64 if case.snr_db >= -3.0 else 96


def cover_events(case, cells, result, reason):
    """Test plan points that only the stimulus shows: k of the detected signal and data transitions."""
    if reason != 0 or not case.signals:
        return []
    job = case.job
    n = 1 << job["log2n"]
    block = 2 * n << job["log2k"]
    sig = case.signals[0]
    points = []
    found = [c for c in cells if c.get("verify", {}).get("confirmed")]
    if result["state"] == 3 and found and sig.phase == int(sig.phase):
        k = (found[0]["base"] - int(sig.phase)) % n or n
        if k == 1:
            points.append("k_one")
        if k == n:
            points.append("k_n")
    if any(0 < flip < 2 * block and flip % block != 0 for flip in sig.flips):
        points.append("data_transition_in_block")
    return points


def write_case(out, index, case, time, name):
    job = case.job
    n = 1 << job["log2n"]
    capture_len = 4 * n
    cap_time = time + IDLE
    slot_len = capture_len + TAIL
    i8, q8 = slot_samples(case, slot_len, time, cap_time)
    qi, _ = requantize(i8[:capture_len], REQUANT)
    qq, _ = requantize(q8[:capture_len], REQUANT)
    set_conf(case, qi, qq)
    writes = register_writes(case, cap_time)
    reason = check_job(job, case.code)
    print("job %d of %s: link %d N %d F %d Nth %d L %d taps 0x%x step %d span %d bins %d excl %d peak_thr %d "
          "conf_thr %d window %d cap_time %d reason %d" % (
              index, name, job["link"], n, job["folds"], job["nth"], case.code.length, case.code.taps,
              job["step"], job["span"], job["bins"], job["excl"], job["peak_thr"], job["conf_thr"], case.window,
              cap_time, reason))
    for sig in case.signals:
        print("  signal at phase %.3f chips, bin %d, amplitude %.2f, flips %s" % (
            sig.phase, sig.bin_value, sig.amplitude, list(sig.flips)))
    acq = Acquisition(job, case.code, qi, qq, cap_time)
    result = acq.run()
    cells = acq.cells
    candidates = sum(1 for c in cells if c["candidate"])
    false_alarms = sum(1 for c in cells if "verify" in c and not c["verify"]["confirmed"])
    for c in cells:
        if c["candidate"] or c is cells[-1]:
            print("  model cell bin %d step %d base %d Ns %d peaks %s%s" % (
                c["bin"], c["step"], c["base"], c["ns"], [(p[0], p[1], int(p[3])) for p in c["peaks"]],
                " verify %s" % {k: v for k, v in c["verify"].items() if k != "fcw"} if "verify" in c else ""))
    print("  model: state %s after %d cells, %d candidates, %d false alarms" % (
        result["state"], result["visited"], candidates, false_alarms))
    fields = {"reason": reason, "link": job["link"], "state": result["state"] or 0, "cap_time": cap_time,
              "chips": result.get("chips", 0), "frac": result.get("frac", 0), "bin": result.get("bin", 0) & 0xFF,
              "fcw": result.get("fcw", 0), "segment": result.get("segment", 0) & 0xFF, "ns": result.get("ns", 0),
              "metric": result.get("metric", 0), "cells": result["visited"], "candidates": candidates,
              "false_alarms": false_alarms, "bins": job["bins"], "steps": len(acq.bases), "n": n,
              "length": case.code.length, "signal": int(bool(case.signals)), "tolerance": truth_tolerance(case),
              "exc_on": result["exc_on"], "exc_shift": result["exc_shift"], "exc_zeroed": result["exc_zeroed"]}
    if case.signals:
        sig = case.signals[0]
        theta = int(round(sig.phase * 256)) % (case.code.length * 256)
        fields["true_theta"] = theta
        fields["true_bin"] = sig.bin_value & 0xFF
        if result["state"] == 3:
            error = (result["chips"] * 256 + result["frac"] - theta) % (case.code.length * 256)
            error = min(error, case.code.length * 256 - error)
            print("  model phase error against the injected phase: %d/256 chip" % error)
    for point in cover_events(case, cells, result, reason):
        fields["cover_" + point] = 1
        print("  cover event %s" % point)
    if name == "random":
        x = (i8[:capture_len] + 1j * q8[:capture_len]).astype(np.complex128)
        bins = [(b, ((b * job["step_fcw"]) & MASK32) / 2.0 ** 32) for b in bin_order(job["bins"])]
        found = float_detect(case, xt_float.wipe(x, 0.0), bins)
        fields["float_state"] = 3 if found else 4
        if fields["float_state"] != fields["state"]:
            print("  float and bit-exact models disagree, drawing again")
            return None
        print("  float model: %s" % ("detected bin %d phase %d" % (found["bin"], found["phase"]) if found
                                     else "not found"))
    with open(os.path.join(out, "stream_%d.hex" % index), "w") as handle:
        beats = [(0, 0, 0, 0)] * IDLE
        beats += [(int(i8[s]), int(q8[s]), 8 | job["link"], int(s == slot_len - 1)) for s in range(slot_len)]
        beats += [(0, 0, 0, 0)] * GAP
        for i, q, user, last in beats:
            handle.write("%04x %x %x\n" % (((q & 0xFF) << 8) | (i & 0xFF), user, last))
    with open(os.path.join(out, "job_%d.txt" % index), "w") as handle:
        for addr, data in writes:
            handle.write("%03x %08x\n" % (addr, data & MASK32))
    with open(os.path.join(out, "expect_%d.txt" % index), "w") as handle:
        for key, value in fields.items():
            handle.write("%s %d\n" % (key, value))
    return time + IDLE + slot_len + GAP


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options, rest = parser.parse_known_args()
    args = parse_plusargs(rest)
    name = args.get("case", "clean_smoke")
    cases = build(name, options.seed, args)
    os.makedirs(options.out, exist_ok=True)
    time = 0
    for index, case in enumerate(cases):
        end = write_case(options.out, index, case, time, name)
        draw = 1
        while end is None and draw < 8:
            case = random_job(options.seed * 7919 + index + 1000 * draw, int(args.get("bins", "0")))
            end = write_case(options.out, index, case, time, name)
            draw += 1
        if end is None:
            raise SystemExit("no random job on which the models agree")
        time = end
    with open(os.path.join(options.out, "case.txt"), "w") as handle:
        handle.write("jobs %d\n" % len(cases))
    return 0


if __name__ == "__main__":
    sys.exit(main())
