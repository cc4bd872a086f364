#!/usr/bin/env python3
"""Noise-free ranging floor of the tracker model over every delay and a set of carrier phases"""
import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from xt_code import CodeConfig  # noqa: E402
from xt_trk_float import phase_error  # noqa: E402
from xt_trk_model import MASK32, PULL, TRACK, Settings, Tracker, handoff_context  # noqa: E402
from xt_trk_signal import TrackSignal, generate  # noqa: E402

GAINS = 0x02050202
SLOT = 8192
OFFSETS = (1.0 / 8192, 0.0)
AMPLITUDES = (96.0, 127.0)
LOG2KS = (0, 1, 2)
PHASES = 8


def run_case(case):
    """Worst error in 1/256 chip of the settled dumps of one delay, carrier phase, K, amplitude and offset."""
    log2k, delay, phase, amplitude, offset, slots, settle = case
    code = CodeConfig()
    sig = TrackSignal(code, 1 << log2k, code_phase=20000 + delay / 256.0, fcw=offset, amplitude=amplitude,
                      carrier_phase=2 * np.pi * phase / PHASES)
    settings = Settings(gains=GAINS)
    tracker = Tracker(settings)

    # Start three steps of 1/256 chip off on the exact carrier word, as after an acquisition
    start = 4096
    guess = int(round(sig.phase_at(start) * 256)) + 3
    ctx = handoff_context(code, log2k, guess // 256, guess % 256, int(round(offset * 2 ** 32)) & MASK32, start,
                          settings)
    ctx.state = PULL
    tracker.ctx[0] = ctx
    tracker.state[0] = PULL
    worst = 0.0
    for s in range(slots):
        t0 = start + s * SLOT
        _, i8, q8 = generate(sig, SLOT, t0)
        dumps = tracker.live_slot(0, i8, q8, t0)
        if s < settle:
            continue
        for dump in dumps:
            truth = sig.phase_at(dump["time"])
            error = 256 * phase_error(dump["chip"] + dump["frac"] / 2.0 ** 32, truth, code.length)
            if abs(error) > abs(worst):
                worst = error
    return worst, tracker.state[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--slots", type=int, default=12, help="slots of 8,192 samples per run")
    parser.add_argument("--settle", type=int, default=6, help="slots left out before the worst error is taken")
    parser.add_argument("--step", type=int, default=1, help="delay step in 1/256 chip")
    parser.add_argument("--phases", type=int, default=PHASES)
    args = parser.parse_args()
    begin = time.time()
    print("noise-free ranging: delays 0 to 255/256 chip in steps of %d/256, %d carrier phases, gains 0x%08x" % (
        args.step, args.phases, GAINS))
    print("%d slots of %d samples per run, the dumps of slots %d to %d count, %d jobs" % (
        args.slots, SLOT, args.settle, args.slots - 1, args.jobs))
    summary = []
    with multiprocessing.Pool(args.jobs) as pool:
        for offset in OFFSETS:
            for amplitude in AMPLITUDES:
                for log2k in LOG2KS:
                    cases = [(log2k, delay, phase, amplitude, offset, args.slots, args.settle)
                             for delay in range(0, 256, args.step) for phase in range(args.phases)]
                    results = pool.map(run_case, cases, chunksize=8)
                    errors = np.array([abs(r[0]) for r in results])
                    unlocked = sum(1 for r in results if r[1] != TRACK)
                    order = np.argsort(-errors)
                    worst_delays = []
                    for index in order:
                        delay = cases[index][1]
                        if delay not in worst_delays:
                            worst_delays.append(delay)
                        if len(worst_delays) == 3:
                            break
                    top = cases[order[0]]
                    by_delay = errors.reshape(-1, args.phases).max(axis=1)
                    summary.append((offset, amplitude, 1 << log2k, errors.max(), by_delay.mean(), unlocked))
                    print("offset %-12s %5.1f LSB K %d: worst %.3f/256 chip at delay %3d/256, phase %d/%d; "
                          "mean of the worst per delay %.3f/256; worst delays %s; %d runs not in track "
                          "(%.0f s)" % ("1/8192" if offset else "0 (static)", amplitude, 1 << log2k,
                                        errors.max(), top[1], top[2], args.phases, by_delay.mean(),
                                        "/".join("%d" % d for d in worst_delays), unlocked, time.time() - begin),
                          flush=True)
    print("summary (worst error in 1/256 chip):")
    print("  %-12s %-9s %s" % ("offset", "amplitude", "  ".join("K %d" % (1 << k) for k in LOG2KS)))
    for offset in OFFSETS:
        for amplitude in AMPLITUDES:
            row = [entry for entry in summary if entry[0] == offset and entry[1] == amplitude]
            print("  %-12s %5.1f LSB %s" % ("1/8192" if offset else "0 (static)", amplitude,
                                           "  ".join("%.3f" % entry[3] for entry in row)))
    turning = [entry for entry in summary if entry[0]]
    misses = [entry for entry in turning if entry[3] > 1.0 or entry[5]]
    print("turning carrier: %s" % ("every delay, phase and K within 1/256 chip and in track" if not misses else
                                   "%d of %d sets miss 1/256 chip or track" % (len(misses), len(turning))))
    print("run time %.0f s" % (time.time() - begin))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
