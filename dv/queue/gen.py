#!/usr/bin/env python3
"""Stimulus and expected results of the job queue tests"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from xt_code import CodeConfig  # noqa: E402
from xt_model import check_job, correlate, coverage, wipe_stream  # noqa: E402
from xt_queue_model import (MASK32, LinkSignal, SlotStream, arming_order, expected_result,  # noqa: E402
                            grid_cells)

REQUANT = 3
SCALE = 24.0
NOISE = 8.0
TAIL = 64

# Code of each link: degree, taps, init, length
LINK_CODES = [
    (17, [3, 17], 0x1FFFF, 131071),
    (15, [1, 15], 0x5A5A, 30001),
    (18, [7, 18], 0x2F00F, 200003),
    (20, [3, 20], 0x12345, 700001),
    (17, [3, 17], 0x0F0F0, 99991),
    (21, [2, 21], 0x1ABCDE, 1500007),
    (22, [1, 22], 0x2AAAAA, 3000017),
    (23, [5, 23], 0x7FFFF, 5000011),
]


def parse_plusargs(words):
    args = {}
    for word in words:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            args[key] = value
    return args


def link_code(link):
    degree, taps, init, length = LINK_CODES[link]
    return CodeConfig(sum(1 << (t - 1) for t in taps), degree, init, length)


class QueueJob:
    """One job with its code, its signal (or none) and its register writes."""

    def __init__(self, link, log2n, folds, nth, bins, steps, signal_step=None, signal_bin=0, budget=0,
                 peak_thr=0, rng=None, code=None, win_start=None):
        self.code = code or link_code(link)
        n = 1 << log2n
        step = coverage(folds, nth, log2n)
        self.job = {"link": link, "log2n": log2n, "folds": folds, "log2k": 0, "nth": nth, "handoff": 0,
                    "step": step, "win_start": 0, "span": step * steps, "ref_time": 0, "center_fcw": 0,
                    "step_fcw": (1 << 32) // (2 * n), "bins": bins, "excl": n // 64, "peak_thr": peak_thr,
                    "conf_thr": MASK32, "budget": budget}
        rng = rng or np.random.default_rng(link)
        self.job["win_start"] = int(rng.integers(0, self.code.length))
        if win_start is not None:
            self.job["win_start"] = win_start
        self.signal = None
        if signal_step is not None:
            offset = signal_step * step + int(rng.integers(step // 4, step - step // 4))
            phase0 = self.job["win_start"] + offset
            self.signal = LinkSignal(self.code, phase0, signal_bin, self.job["step_fcw"])
            self.signal_offset = offset
        self.expected = []
        self.keep_conf = False
        # Capture times that the model gives outcomes for, else the first full slots of the link
        self.captures = None

    @property
    def n(self):
        return 1 << self.job["log2n"]

    def set_conf(self, qi, qq, cap_time):
        """Confirmation threshold between the noise metric and the true metric."""
        n = self.n
        di, dq = wipe_stream(qi, qq, 0, n, 1)
        noise = 8.0 * np.sqrt(n) * float(np.sqrt(np.mean(di.astype(float) ** 2 + dq.astype(float) ** 2)))
        word = (self.signal.bin_value * self.job["step_fcw"]) & MASK32
        phase = int(np.floor(self.signal.phase0 + cap_time)) % self.code.length
        truth = correlate(*wipe_stream(qi, qq, word, n, 1), self.code, phase, 0, n, 1)
        self.job["conf_thr"] = int(max(2.5 * noise, 0.4 * truth))

    def writes(self):
        job, code, link = self.job, self.code, self.job["link"]
        ctrl = (link | (job["log2n"] << 4) | (job["folds"] << 8) | (job["log2k"] << 16) | (job["nth"] << 20)
                | (job["handoff"] << 24))
        return [(0x100 + 16 * link + 0, code.taps), (0x100 + 16 * link + 4, code.degree),
                (0x100 + 16 * link + 8, code.init), (0x100 + 16 * link + 12, code.length),
                (0x010, REQUANT), (0x200, ctrl), (0x204, job["step"]), (0x208, job["win_start"]),
                (0x20C, job["span"]), (0x210, job["ref_time"] & MASK32), (0x214, job["ref_time"] >> 32),
                (0x218, job["center_fcw"]), (0x21C, job["step_fcw"]), (0x220, job["bins"]),
                (0x224, job["excl"]), (0x228, job["peak_thr"]), (0x22C, job["conf_thr"]),
                (0x230, job["budget"])]


def eight_links(stream, args):
    """Eight jobs of different sizes, one per link, every link with slots in turn."""
    rng = np.random.default_rng(int(args.get("seed", "1")))
    jobs = {
        0: QueueJob(0, 10, 4, 2, 1, 1, signal_step=0, rng=rng),
        1: QueueJob(1, 10, 3, 1, 2, 1, peak_thr=6000, rng=rng),
        2: QueueJob(2, 11, 5, 3, 1, 2, signal_step=1, rng=rng),
        3: QueueJob(3, 10, 6, 4, 2, 2, signal_step=1, signal_bin=1, rng=rng),
        4: QueueJob(4, 10, 4, 2, 1, 2, rng=rng),
        5: QueueJob(5, 10, 8, 2, 3, 1, signal_step=0, signal_bin=-1, rng=rng),
        6: QueueJob(6, 10, 5, 4, 1, 1, signal_step=0, rng=rng),
        7: QueueJob(7, 10, 3, 3, 2, 1, rng=rng),
    }
    submitted = [5, 2, 7, 0, 3, 6, 1, 4]
    stream.idle(600)
    for _ in range(int(args.get("rounds", "10"))):
        for link in range(8):
            job = jobs[link]
            stream.slot(link, 4 * job.n + TAIL, job.signal)
            stream.idle(40)
    return [jobs[link] for link in submitted], {"order": arming_order(submitted)}


def budget_split(stream, args):
    """One noise-only job of nine cells whose pass is split by a cycle budget."""
    rng = np.random.default_rng(7)
    job = QueueJob(2, 10, 4, 2, 3, 3, budget=int(args.get("budget", "12000")), rng=rng)
    stream.idle(300)
    for _ in range(int(args.get("rounds", "14"))):
        stream.slot(2, 4 * job.n + TAIL)
        stream.idle(200)
        stream.slot(5, 1500)
        stream.idle(int(rng.integers(200, 3000)))
    return [job, job], {}


def budget_false_alarm(stream, args):
    """A split pass with a decoy in step 1 that every bin verifies and rejects."""
    rng = np.random.default_rng(23)
    job = QueueJob(2, 10, 4, 2, 3, 3, signal_step=1, budget=int(args.get("budget", "12000")), rng=rng)
    job.keep_conf = True
    stream.idle(300)
    for _ in range(int(args.get("rounds", "14"))):
        stream.slot(2, 4 * job.n + TAIL, job.signal)
        stream.idle(200)
        stream.slot(5, 1500)
        stream.idle(int(rng.integers(200, 3000)))
    return [job], {}


def capture_drop(stream, args):
    """Slots that end during the capture, then a full slot of the armed link."""
    rng = np.random.default_rng(11)
    job = QueueJob(1, 10, 4, 2, 2, 1, signal_step=0, signal_bin=1, rng=rng)
    n = job.n
    stream.idle(500)
    stream.slot(1, 2 * n, job.signal, with_last=True)
    stream.idle(3000)
    stream.slot(1, n + 5, job.signal, with_last=False)
    stream.slot(3, 700)
    stream.idle(3000)
    stream.slot(1, 4 * n - 1, job.signal, with_last=True)
    stream.idle(3000)
    for _ in range(3):
        stream.slot(1, 4 * n + TAIL, job.signal)
        stream.idle(2000)
        stream.slot(6, 900)
        stream.idle(9000)
    return [job], {"drops": 3}


def slot_end_search(stream, args):
    """A slot exactly one capture long, then more slots of the link while the search runs."""
    rng = np.random.default_rng(13)
    job = QueueJob(4, 10, 4, 2, 3, 2, signal_step=1, signal_bin=-1, rng=rng)
    n = job.n
    stream.idle(500)
    stream.slot(4, 4 * n, job.signal, with_last=True)
    for _ in range(4):
        stream.slot(0, 600)
        stream.slot(4, 2 * n, job.signal)
        stream.idle(900)
        stream.slot(4, 4 * n + TAIL, job.signal)
        stream.idle(1500)
    return [job], {}


def abort_stages(stream, args):
    """Jobs aborted while queued, armed, capturing, searching and verifying, then a detection."""
    rng = np.random.default_rng(17)
    jobs = [QueueJob(0, 10, 4, 2, 1, 1, rng=rng),
            QueueJob(3, 10, 4, 2, 1, 1, rng=rng),
            QueueJob(4, 10, 4, 2, 2, 2, rng=rng),
            QueueJob(5, 10, 4, 2, 3, 2, rng=rng),
            QueueJob(6, 10, 4, 2, 1, 1, signal_step=0, rng=rng),
            QueueJob(7, 10, 5, 2, 2, 2, signal_step=1, signal_bin=1, rng=rng)]
    stream.idle(400)
    marks = {}
    for index in (2, 3, 4, 5):
        job = jobs[index]
        marks["slot_%d" % index] = stream.slot(job.job["link"], 4 * job.n + TAIL, job.signal)
        stream.idle(200)
        marks["end_%d" % index] = stream.time
    return jobs, marks


def park_candidate(stream, args):
    """One bin of four steps with a decoy in the last, for a search that stops with the decoy in flight."""
    rng = np.random.default_rng(29)
    job = QueueJob(6, 10, 4, 2, 1, 4, signal_step=3, budget=int(args.get("budget", "0")), rng=rng)
    job.keep_conf = True
    stream.idle(300)
    for _ in range(int(args.get("rounds", "12"))):
        stream.slot(6, 4 * job.n + TAIL, job.signal)
        stream.idle(int(rng.integers(2000, 4000)))
    # The decoy also shows in step 2, whose window overlaps step 3, so step 1 is the last clean cell
    return [job], {"clean_step": 1}


def abort_pairs(stream, args):
    """A job armed on link 4 with two short jobs queued behind it, then slots of every link."""
    rng = np.random.default_rng(31)
    jobs = [QueueJob(4, 10, 4, 2, 1, 2, rng=rng),
            QueueJob(0, 10, 4, 2, 1, 1, rng=rng),
            QueueJob(3, 10, 4, 2, 1, 1, rng=rng)]
    stream.idle(400)
    marks = {"slot_0": stream.slot(4, 4 * jobs[0].n + TAIL)}
    stream.idle(200)
    marks["end_0"] = stream.time
    for _ in range(int(args.get("rounds", "4"))):
        for job in jobs:
            stream.slot(job.job["link"], 4 * job.n + TAIL)
            stream.idle(int(rng.integers(1500, 3000)))
    return jobs, marks


def bank_wait(stream, args):
    """A second job whose link has a slot while the first job holds the banks."""
    rng = np.random.default_rng(19)
    first = QueueJob(1, 10, 4, 2, 3, 2, rng=rng)
    second = QueueJob(2, 10, 4, 2, 1, 1, signal_step=0, rng=rng)
    stream.idle(400)
    stream.slot(1, 4 * first.n + TAIL)
    stream.idle(100)
    early = stream.slot(2, 4 * second.n + TAIL, second.signal)
    for _ in range(6):
        stream.idle(6000)
        stream.slot(1, 2000)
        stream.idle(6000)
        stream.slot(2, 4 * second.n + TAIL, second.signal)
    return [first, second], {"early": early}


# Slots of the abort trials: 4,196 beats every 4,696, or a frame of 10,000 beats with link 3 at offset 100
# and link 5 at offset 5,000
TRIAL_SLOT = 4196
TRIAL_PERIOD = 4696
TRIAL_FRAME = 10000
BEHIND_OFFSET = 5000


def trial_job(rng):
    """Link 3 on the default code, two bins of two steps, the signal in the last cell (bin +1, step 1)."""
    return QueueJob(3, 10, 4, 2, 2, 2, signal_step=1, signal_bin=1, rng=rng, code=CodeConfig(), win_start=40000)


def trial_slots(args):
    """Slot index of each trial: the first trial runs to its result, so the second one waits longer."""
    spacing = int(args["spacing"])
    first = int(args.get("first_spacing", spacing))
    return [1 + (first + spacing * (t - 1) if t else 0) for t in range(int(args["trials"]))]


def trial_marks(starts, args):
    """Slot of each trial and the abort points of the plusargs."""
    marks = {"trials": int(args["trials"]), "trial": [starts[index] for index in trial_slots(args)]}
    if "aborts" in args:
        marks["abort"] = [int(value) for value in args["aborts"].split(",")]
        marks["aborts"] = len(marks["abort"])
    return marks


def abort_trials(stream, args):
    """Slots of link 3 alone, 40 LSB against 16 LSB of noise, one trial every few slots."""
    stream.scale, stream.noise_sigma = 40.0, 16.0
    rng = np.random.default_rng(37)
    job = trial_job(rng)
    starts = []
    stream.idle(300)
    for _ in range(trial_slots(args)[-1] + 6):
        starts.append(stream.slot(3, TRIAL_SLOT, job.signal))
        stream.idle(TRIAL_PERIOD - TRIAL_SLOT)
    marks = trial_marks(starts, args)
    # Only the first and the last trial run to their results
    job.captures = {marks["trial"][0], marks["trial"][-1]}
    return [job], marks


def abort_behind(stream, args):
    """Frames with a slot of link 3 and one of link 5, for a job of link 5 queued behind link 3."""
    stream.scale, stream.noise_sigma = 40.0, 16.0
    rng = np.random.default_rng(41)
    job = trial_job(rng)
    behind = QueueJob(5, 10, 4, 2, 1, 1, signal_step=0, rng=rng)
    starts = []
    for _ in range(trial_slots(args)[-1] + 6):
        stream.idle(100)
        starts.append(stream.slot(3, TRIAL_SLOT, job.signal))
        stream.idle(BEHIND_OFFSET - 100 - TRIAL_SLOT)
        stream.slot(5, TRIAL_SLOT, behind.signal)
        stream.idle(TRIAL_FRAME - BEHIND_OFFSET - TRIAL_SLOT)
    marks = trial_marks(starts, args)
    # Only the first and the last trial run to their results
    job.captures = {marks["trial"][0], marks["trial"][-1]}
    behind.captures = {start for start, link, _ in stream.slots if link == 5 and start > marks["trial"][0]}
    return [job, behind], marks


def reject(stream, args):
    """No stimulus beyond a short idle run; the rejections are built in the testbench."""
    stream.idle(100)
    return [QueueJob(0, 10, 4, 2, 1, 1)], {}


SCENARIOS = {"eight_links": eight_links, "budget_split": budget_split, "budget_false_alarm": budget_false_alarm,
             "capture_drop": capture_drop,
             "slot_end_search": slot_end_search, "abort_stages": abort_stages, "park_candidate": park_candidate,
             "abort_pairs": abort_pairs, "bank_wait": bank_wait,
             "reject": reject, "abort_trials": abort_trials, "abort_behind": abort_behind}


def write_expected(out, index, job, stream, full_pass):
    """Outcome of the job for every slot of its link that could be its capture."""
    link = job.job["link"]
    lines = []
    if job.signal is None or job.keep_conf:
        lines.append((-1, {"state": 4, "chips": 0, "frac": 0, "bin": 0, "fcw": 0, "segment": 0, "ns": 0,
                           "metric": 0, "cells": len(grid_cells(job.job, job.code))}))
    else:
        for start, slot_link, length in stream.slots:
            if slot_link != link or length < 4 * job.n:
                continue
            if job.captures is not None and start not in job.captures:
                continue
            qi, qq = stream.capture(start, job.n, REQUANT)
            lines.append((start, expected_result(job.job, job.code, qi, qq, start)))
            if job.captures is None and len(lines) >= 8:
                break
    with open(os.path.join(out, "expect_%d.txt" % index), "w") as handle:
        for cap_time, r in lines:
            handle.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                cap_time, r["state"], r["chips"], r["frac"], r["bin"], r["fcw"], r["segment"], r["ns"],
                r["metric"], r["cells"]))
            print("  job %d link %d capture at %d: state %d after %d cells, chips %d frac %d bin %d" % (
                index, link, cap_time, r["state"], r["cells"], r["chips"], r["frac"], r["bin"]))
    with open(os.path.join(out, "grid_%d.txt" % index), "w") as handle:
        for bin_value, step in grid_cells(job.job, job.code):
            handle.write("%d %d\n" % (bin_value & 0xFF, step))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options, rest = parser.parse_known_args()
    args = parse_plusargs(rest)
    args.setdefault("seed", str(options.seed))
    name = args.get("case", "eight_links")
    stream = SlotStream(SCALE, NOISE, options.seed)
    jobs, info = SCENARIOS[name](stream, args)
    os.makedirs(options.out, exist_ok=True)
    for index, job in enumerate(jobs):
        if job.signal is not None and not job.keep_conf:
            first = next(s for s in stream.slots if s[1] == job.job["link"] and s[2] >= 4 * job.n)
            job.set_conf(*stream.capture(first[0], job.n, REQUANT), first[0])
    for index, job in enumerate(jobs):
        reason = check_job(job.job, job.code)
        print("job %d: link %d N %d F %d Nth %d bins %d step %d span %d budget %d conf %d signal %s reason %d" % (
            index, job.job["link"], job.n, job.job["folds"], job.job["nth"], job.job["bins"], job.job["step"],
            job.job["span"], job.job["budget"], job.job["conf_thr"],
            "none" if job.signal is None else "at offset %d bin %d" % (job.signal_offset, job.signal.bin_value),
            reason))
        if reason != 0:
            raise SystemExit("job %d is not legal (reason %d)" % (index, reason))
        with open(os.path.join(options.out, "job_%d.txt" % index), "w") as handle:
            for addr, data in job.writes():
                handle.write("%03x %08x\n" % (addr, data & MASK32))
        write_expected(options.out, index, job, stream, True)
    stream.write(os.path.join(options.out, "stream.hex"))
    with open(os.path.join(options.out, "slots.txt"), "w") as handle:
        for start, link, length in stream.slots:
            handle.write("%d %d %d\n" % (start, link, length))
    with open(os.path.join(options.out, "case.txt"), "w") as handle:
        handle.write("jobs %d\n" % len(jobs))
        handle.write("beats %d\n" % stream.time)
        for index, job in enumerate(jobs):
            handle.write("link_%d %d\n" % (index, job.job["link"]))
            handle.write("n_%d %d\n" % (index, job.n))
            handle.write("cells_%d %d\n" % (index, len(grid_cells(job.job, job.code))))
        for key, value in info.items():
            if isinstance(value, list):
                for position, item in enumerate(value):
                    handle.write("%s_%d %d\n" % (key, position, item))
            else:
                handle.write("%s %d\n" % (key, value))
    print("case %s: %d jobs, %d beats, %d slots" % (name, len(jobs), stream.time, len(stream.slots)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
