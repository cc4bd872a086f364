"""Stimulus and expected results of the top-level excision tests"""
import os
import re

import numpy as np

import gen
from xt_code import CodeConfig
from xt_excise import excise
from xt_ingress import requantize
from xt_model import Acquisition, check_job, elapsed
from xt_signal import Segment, SignalConfig, stream, write_stream

THR = 0x60
LEVEL_DB = 20.0
# Cycles between the slots of a job that needs more than one activation
SLOT_GAP = 60000
# Samples between the slots of the slow-rate cases, enough to end one activation and arm the next
SLOW_SLOT_GAP = 2000
# Driver gap share of the slow-rate tests, about 40 MS/s at 533 MHz as in the search-rate tests
SLOW_GAP_PERCENT = 92


def interferer(kind, count, start, n, k, power, rng, position=None):
    """Complex interferer samples for sample times start .. start+count-1."""
    t = np.arange(start, start + count, dtype=np.float64)
    if kind in ("carrier_bin", "carrier_half"):
        # Frame bins of one phase are 1 / (2*N*K) cycles per sample apart
        if position is None:
            position = int(rng.integers(40, 2 * n - 40))
        position += 0.5 if kind == "carrier_half" else 0.0
        return np.sqrt(power) * np.exp(1j * (2 * np.pi * position / (2.0 * n * k) * t + 0.4))
    if kind == "band":
        # White noise limited to 1 % of the sample rate
        spectrum = np.fft.fft(rng.standard_normal(count) + 1j * rng.standard_normal(count))
        freq = np.fft.fftfreq(count)
        spectrum[np.abs(((freq - 0.13 + 0.5) % 1.0) - 0.5) > 0.005] = 0.0
        band = np.fft.ifft(spectrum)
        return band * np.sqrt(power / np.mean(np.abs(band) ** 2))
    raise SystemExit("unknown interferer " + kind)


class ExcCase:
    """An acquisition case with interferers, excision settings and the slots of its activations."""

    def __init__(self, case, jams=(), on=1, thr=THR, budget=0, slots=1, first_slot=None, level=None):
        self.case = case
        # Slot gap in samples, and whether the test interrupts the first full activation
        self.slot_gap = SLOT_GAP
        self.skip_first = False
        # Slot level: None as generated, 0 for zeros, -1 for full-scale random samples
        self.level = level
        self.boundary = False
        self.jams = tuple(jams)
        self.on = on
        self.thr = thr
        self.budget = budget
        self.slots = slots
        self.first_slot = first_slot


def size_case(name, log2n, log2k, folds, jams, seed, thr=THR, snr_db=0.0):
    case = gen.poly_case(name, log2k, log2n, folds, 2, 300, 1, (1 << log2k) // 2, seed, snr_db=snr_db,
                         phase_tol=0.25)
    return ExcCase(case, jams, thr=thr)


def build(name, seed, args):
    carrier = [("carrier_bin", LEVEL_DB)]
    half = [("carrier_half", LEVEL_DB)]
    if name == "exc_carrier_bin_n1024_k1":
        return size_case(name, 10, 0, 6, carrier, seed, thr=0x40)
    if name == "exc_carrier_half_n1024_k2":
        return size_case(name, 10, 1, 6, half, seed)
    if name == "exc_two_carriers_n1024_k4":
        return size_case(name, 10, 2, 6, carrier + half, seed)
    if name == "exc_band_n8192_k1":
        return size_case(name, 13, 0, 4, [("band", LEVEL_DB)], seed)
    if name == "exc_carrier_half_n8192_k2":
        return size_case(name, 13, 1, 4, half, seed)
    if name == "exc_carrier_bin_n4096_k4":
        return size_case(name, 12, 2, 4, carrier, seed)
    if name in ("exc_worked", "exc_worked_off"):
        # The documents' worked case, N = 4,096 and F = 8 at -10 dB, with a carrier 20 dB above the noise
        case = gen.one_step_case(name, 12, 8, 2, 200, 2, seed)
        return ExcCase(case, half, on=int(name == "exc_worked"))
    if name == "exc_none":
        return ExcCase(gen.one_step_case(name, 12, 8, 2, 200, 2, seed), ())
    if name == "exc_reject_thr":
        return ExcCase(gen.one_step_case(name, 10, 6, 2, 300, 1, seed, snr_db=0.0), half, thr=0x3F)
    if name == "exc_reject_order":
        # A job that fails check 1 as well reports reason 1
        case = gen.one_step_case(name, 10, 6, 2, 300, 1, seed, snr_db=0.0)
        case.job["log2n"] = 9
        return ExcCase(case, half, thr=0x10)
    if name in ("exc_budget", "exc_resume"):
        # One bin and three steps, a budget that ends inside excision: one cell per activation
        case = gen.one_step_case(name, 10, 6, 2, 300, 1, seed, snr_db=0.0, signal=(name == "exc_resume"))
        job = case.job
        job["span"] = 3 * job["step"]
        if name == "exc_resume":
            case.phase = (case.phase + job["step"]) % case.code.length
        n = 1 << job["log2n"]
        return ExcCase(case, half, budget=4 * n + 600, slots=4)
    if name == "exc_slot_end":
        # The first slot ends after channel 1 and before the capture is complete
        case = gen.one_step_case(name, 10, 6, 2, 300, 1, seed, snr_db=0.0)
        n = 1 << case.job["log2n"]
        return ExcCase(case, half, slots=2, first_slot=3 * n)
    if name in ("exc_scale_low", "exc_scale_high"):
        # A capture of zeros and one of full-scale random samples: the two ends of the shift range
        case = gen.one_step_case(name, 10, 6, 2, 300, 1, seed, snr_db=0.0)
        # A threshold of one keeps the metric 0 of a capture of zeros from confirming
        case.job["conf_thr"] = 1 if name.endswith("low") else 0
        return ExcCase(case, (), level=0.0 if name.endswith("low") else -1.0)
    if name in ("exc_boundary_k2", "exc_boundary_k4"):
        # Frames whose floor powers fall on both sides of a scale step
        log2k = 1 if name.endswith("k2") else 2
        exc = size_case(name, 10, log2k, 6, (), seed, snr_db=-3.0)
        exc.boundary = True
        return exc
    if name.startswith("exc_interrupt"):
        return size_case(name, 10, 0, 6, half, seed)
    if name.startswith("exc_slow_"):
        return slow_case(name, seed, args)
    if name == "exc_fold_carrier_p2":
        # Folded input at P = 2, N = 1,024: five frames of 2N a phase, a carrier halfway between bins
        case = gen.fold_case(name, 1, 0, 10, 8, 2, 300, 1, 0, seed, snr_db=-3.0, phase_tol=0.25)
        return ExcCase(case, half)
    if name == "exc_fold_resume_p2":
        # P = 2 without excision, one bin and three steps, a budget of one cell an activation: the job parks
        # and resumes on later slots, whose windows move with the time since the reference time
        case = gen.fold_case(name, 1, 0, 10, 8, 2, 300, 1, 0, seed, snr_db=-3.0)
        job = case.job
        job["span"] = 3 * job["step"]
        case.phase = (case.phase + 2 * job["step"]) % case.code.length
        case.ref_time = 100
        n = 1 << job["log2n"]
        return ExcCase(case, (), on=0, budget=6 * n + 600, slots=4)
    if name.startswith("exc_handoff"):
        case = size_case(name, 10, 0, 6, half, seed)
        case.case.job["handoff"] = 1
        return case
    raise SystemExit("unknown case " + name)


def slow_case(name, seed, args):
    """Cases of the slow-rate tests, named exc_slow_<kind>_n<N>_k<K>."""
    found = re.fullmatch(r"exc_slow_(clean|interrupt|slot_end)_n(1024|4096)_k(1|4)", name)
    if not found:
        raise SystemExit("unknown case " + name)
    kind = found.group(1)
    log2n = int(found.group(2)).bit_length() - 1
    log2k = int(found.group(3)).bit_length() - 1
    exc = size_case(name, log2n, log2k, 6 if log2n == 10 else 4, [("carrier_half", LEVEL_DB)], seed)
    exc.slot_gap = SLOW_SLOT_GAP
    if kind == "interrupt":
        # Two full slots: the test interrupts the first activation, and a new job takes the second slot
        exc.slots = 2
        exc.skip_first = True
    elif kind == "slot_end":
        # The first slot ends the given number of samples after channel 1 is complete, or with it at 0
        after_half = int(args.get("after_half", "0"))
        n, k = 1 << log2n, 1 << log2k
        if not 0 <= after_half < 2 * n * k:
            raise SystemExit("slot end needs +after_half between 0 and %d" % (2 * n * k - 1))
        exc.slots = 2
        exc.first_slot = 2 * n * k + after_half
    return exc


def print_schedule(n, k, start, gap_percent, after_half):
    """Print where the first half of the first capture ends in samples and in cycles at the test's rate."""
    per_sample = 100.0 / (100 - gap_percent)
    log2 = (2 * n).bit_length() - 1
    half = 2 * n * k
    # K forward frames of 2N points at two points a cycle, N cycles apart, then the engine latency
    frames = k * n + (n + 6 * log2 - 3)
    print("rate: %d %% gaps, %.1f cycles a sample on average (%.1f MS/s at 533 MHz)" % (
        gap_percent, per_sample, 533.0 / per_sample))
    print("first capture: samples %d to %d of the stream, channel 1 complete at sample %d (%d samples, about "
          "%.0f cycles after the capture start), cap_done at sample %d (about %.0f cycles)" % (
              start, start + 4 * n * k - 1, start + half - 1, half, half * per_sample, start + 4 * n * k - 1,
              4 * n * k * per_sample))
    print("frames 0 started at the first half leave the engine about %d cycles (%.0f samples) later, "
          "the second half lasts about %.0f cycles" % (frames, frames / per_sample, half * per_sample))
    if after_half:
        print("the test acts %d samples after the first half, about %.0f cycles, %.0f cycles before cap_done" % (
            after_half, after_half * per_sample, (half - after_half) * per_sample))


def slot_signal(case, cap_time, k):
    return SignalConfig(case.code, k, case.snr_db, (case.phase - cap_time / k) % case.code.length, case.fcw,
                        case.carrier_phase, case.flips, gen.SCALE, case.seed, case.noise)


def add_jams(exc, beats, start, count, rng):
    """Add the interferers to one slot and keep its total level at SCALE rms per component."""
    case = exc.case
    n, k = 1 << case.job["log2n"], 1 << case.job["log2k"]
    snr = 10.0 ** (case.snr_db / 10.0) if case.signal else 0.0
    noise_power = 2.0 * gen.SCALE ** 2 / (1.0 + snr)
    span = slice(start, start + count)
    x = beats["i8"][span].astype(np.float64) + 1j * beats["q8"][span].astype(np.float64)
    jam_power = 0.0
    for kind, level in exc.jams:
        power = noise_power * 10.0 ** (level / 10.0)
        x = x + interferer(kind, count, start, n, k, power, rng)
        jam_power += power
    x = x * np.sqrt(2.0 * gen.SCALE ** 2 / (2.0 * gen.SCALE ** 2 + jam_power))
    beats["i8"][span] = np.clip(np.round(x.real), -128, 127)
    beats["q8"][span] = np.clip(np.round(x.imag), -128, 127)


def scale_to_boundary(exc, beats, start, capture_len, n, k):
    """Scale the slot until its frames ask for different scales, so the activation scale decides."""
    span = slice(start, start + capture_len + 64)
    i8 = beats["i8"][span].astype(np.float64)
    q8 = beats["q8"][span].astype(np.float64)
    for factor in np.arange(0.70, 1.60, 0.01):
        si = np.clip(np.round(i8 * factor), -128, 127)
        sq = np.clip(np.round(q8 * factor), -128, 127)
        qi, _ = requantize(si[:capture_len], gen.REQUANT)
        qq, _ = requantize(sq[:capture_len], gen.REQUANT)
        frames = excise(qi, qq, n, k, exc.thr, p=1 << exc.case.job.get("log2p", 0))["frames"]
        scales = sorted({frame["g"] for frame in frames.values()})
        if len(scales) > 1:
            print("level scaled by %.2f: frame scales %s" % (factor, [frames[t]["g"] for t in sorted(frames)]))
            beats["i8"][span] = si
            beats["q8"][span] = sq
            return
    raise SystemExit("no level between 0.7 and 1.6 puts the frames on both sides of a scale step")


def main(name, seed, args, out):
    exc = build(name, seed, args)
    case = exc.case
    job = case.job
    job["excise"] = exc.on
    job["exc_thr"] = exc.thr
    job["budget"] = exc.budget
    log2n = max(job["log2n"], 10)
    n, k = 1 << log2n, 1 << job["log2k"]
    log2p = job.get("log2p", 0)
    capture_len = 2 * ((1 << log2p) + 1) * n * k

    # Slots: the first may be cut short, later ones follow after a gap that covers an activation
    segments = [Segment(gen.IDLE, 0, False)]
    starts = []
    time = gen.IDLE
    for index in range(exc.slots):
        length = exc.first_slot if (index == 0 and exc.first_slot) else capture_len + 64
        starts.append(time)
        segments.append(Segment(length, job["link"], True, True))
        time += length
        gap = exc.slot_gap if index + 1 < exc.slots else 32
        segments.append(Segment(gap, 0, False))
        time += gap
    job["ref_time"] = case.ref_time
    e = elapsed(gen.IDLE, case.ref_time)
    moved = abs(e) >> job["log2k"]
    job["win_start"] = (case.window - (moved if e >= 0 else -moved)) % case.code.length
    sig = SignalConfig(case.code, k, case.snr_db, (case.phase - gen.IDLE / k) % case.code.length, case.fcw,
                       case.carrier_phase, case.flips, gen.SCALE, case.seed, case.noise)
    link_signals = {job["link"]: sig}
    if not case.signal:
        link_signals[job["link"]] = SignalConfig(case.code, k, -60.0, 0.0, 0.0, 0.0, (), gen.SCALE, case.seed,
                                                 True, 0.0)
    beats = stream(segments, link_signals, 0)
    rng = np.random.default_rng(seed + 99)
    for index, start in enumerate(starts):
        length = exc.first_slot if (index == 0 and exc.first_slot) else capture_len + 64
        add_jams(exc, beats, start, length, rng)
        if exc.level == 0.0:
            beats["i8"][start:start + length] = 0
            beats["q8"][start:start + length] = 0
        elif exc.level == -1.0:
            beats["i8"][start:start + length] = rng.choice([-127, 127], length)
            beats["q8"][start:start + length] = rng.choice([-127, 127], length)
    if exc.boundary:
        scale_to_boundary(exc, beats, starts[0], capture_len, n, k)

    # Confirmation threshold from the first full capture, cleaned when excision is on
    full = [s for index, s in enumerate(starts) if not (index == 0 and (exc.first_slot or exc.skip_first))]
    first = full[0]
    qi, _ = requantize(beats["i8"][first:first + capture_len], gen.REQUANT)
    qq, _ = requantize(beats["q8"][first:first + capture_len], gen.REQUANT)
    if job["conf_thr"] == 0:
        if exc.on and job["exc_thr"] >= 0x40:
            cleaned = excise(qi, qq, n, k, job["exc_thr"], p=1 << log2p)
            job["conf_thr"] = gen.expected_conf(case, cleaned["qi"], cleaned["qq"])
        else:
            job["conf_thr"] = gen.expected_conf(case, qi, qq)
    reason = check_job(job, case.code)
    print("case %s seed %d: N %d F %d K %d Nth %d step %d span %d bins %d phase %.2f, excision %d thr 0x%02x, "
          "interferers %s, budget %d, %d slots, reason %d" % (
              name, seed, n, job["folds"], k, job["nth"], job["step"], job["span"], job["bins"], case.phase,
              exc.on, exc.thr, list(exc.jams), exc.budget, exc.slots, reason))

    if name.startswith("exc_slow_"):
        print_schedule(n, k, starts[0], int(args.get("sample_gap", SLOW_GAP_PERCENT)),
                       int(args.get("after_half", "0")))

    # Activations: one per full slot, each on its own capture, until the job ends
    result = None
    cap_time = 0
    cleaned = None
    start_cell = 0
    total_cells = job["bins"] * len(Acquisition(dict(job, excise=0), case.code, qi, qq, first).bases)
    activations = 0
    if reason == 0:
        for cap_time in full:
            qi, _ = requantize(beats["i8"][cap_time:cap_time + capture_len], gen.REQUANT)
            qq, _ = requantize(beats["q8"][cap_time:cap_time + capture_len], gen.REQUANT)
            acq = Acquisition(job, case.code, qi, qq, cap_time)
            result = acq.run(max_cells=1 if exc.budget else None, start=start_cell)
            activations += 1
            cleaned = acq.excision
            for cell in acq.cells:
                print("model: activation %d at %d, cell bin %d step %d, candidate %d%s" % (
                    activations, cap_time, cell["bin"], cell["step"], int(cell["candidate"]),
                    ", confirmed %d" % cell["verify"]["confirmed"] if "verify" in cell else ""))
            start_cell += result["visited"]
            if result["state"] is None and start_cell >= total_cells:
                result["state"] = 4
            if result["state"] is not None:
                break
        if result["state"] is None:
            raise SystemExit("model: the job does not end within %d slots" % exc.slots)
        print("model: state %d after %d activations, excision on %d shift %d largest zeroed count %d" % (
            result["state"], activations, result["exc_on"], result["exc_shift"], result["exc_zeroed"]))
        if cleaned is not None:
            print("model: zeroed bins per frame %s" % sorted(cleaned["zeroed"].items()))

    os.makedirs(out, exist_ok=True)
    write_stream(os.path.join(out, "stream.hex"), beats)
    link = job["link"]
    writes = [(0x100 + 16 * link + 0, case.code.taps), (0x100 + 16 * link + 4, case.code.degree),
              (0x100 + 16 * link + 8, case.code.init), (0x100 + 16 * link + 12, case.code.length),
              (0x010, gen.REQUANT),
              (0x200, link | (job["log2n"] << 4) | (job["folds"] << 8) | (job["log2k"] << 16) | (job["nth"] << 20)
               | (job["handoff"] << 24) | (log2p << 25)),
              (0x204, job["step"]), (0x208, job["win_start"]), (0x20C, job["span"]),
              (0x210, job["ref_time"] & 0xFFFFFFFF), (0x214, job["ref_time"] >> 32),
              (0x218, job["center_fcw"]), (0x21C, job["step_fcw"]), (0x220, job["bins"]), (0x224, job["excl"]),
              (0x228, job["peak_thr"]), (0x22C, job["conf_thr"]), (0x230, job["budget"]),
              (0x23C, exc.on | (exc.thr << 8))]
    with open(os.path.join(out, "job.txt"), "w") as handle:
        for addr, data in writes:
            handle.write("%03x %08x\n" % (addr, data & 0xFFFFFFFF))
    result = result or {"state": 0, "visited": 0, "exc_on": 0, "exc_shift": 0, "exc_zeroed": 0}
    length = case.code.length
    # The code phase at the capture of the last activation, which moved with the time since the first slot
    phase = (case.phase + (cap_time - gen.IDLE) / k) % length if cap_time else case.phase
    true256 = int(round(phase * 256)) % (256 * length)
    fields = {"reason": reason, "link": link, "state": result["state"], "cap_time": cap_time,
              "chips": result.get("chips", 0), "frac": result.get("frac", 0), "bin": result.get("bin", 0),
              "fcw": result.get("fcw", 0), "segment": result.get("segment", 0) & 0xFF, "ns": result.get("ns", 0),
              "metric": result.get("metric", 0), "cells": start_cell, "false_alarms": 0,
              "true_chips": int(np.floor(phase)) % length, "signal": int(case.signal), "n": n,
              "capture_end": (full[0] if full else 0) + capture_len, "true_phase256": true256, "length": length,
              "offset": result.get("offset", 0), "exc_on": result["exc_on"], "exc_shift": result["exc_shift"],
              "exc_zeroed": result["exc_zeroed"], "exc_words": 0, "activations": activations,
              "nk": n * k, "first_start": starts[0], "first_half": starts[0] + capture_len // 2,
              "first_done": starts[0] + capture_len,
              "first_end": starts[0] + (exc.first_slot if exc.first_slot else capture_len + 64),
              "next_start": starts[1] if len(starts) > 1 else 0}
    if case.phase_tol is not None:
        fields["phase_tol256"] = int(case.phase_tol * 256)
    if cleaned is not None:
        # Cleaned capture words of the last activation, in the capture layout
        words = cleaned["words"]
        with open(os.path.join(out, "capture.hex"), "w") as handle:
            count = 0
            # Lane l holds the blocks b = l, l + 2, ... of 0 to P of each channel, N*K/4 words each
            for c in range(2):
                for lane in range(2):
                    count_blocks = len(range(lane, (1 << log2p) + 1, 2))
                    for address in range(c * 0x1000, c * 0x1000 + count_blocks * n * k // 4):
                        handle.write("%x %04x %08x\n" % (lane, address, int(words[lane, address]) & 0xFFFFFFFF))
                        count += 1
        fields["exc_words"] = count
    with open(os.path.join(out, "expected.txt"), "w") as handle:
        for key, value in fields.items():
            handle.write("%s %d\n" % (key, value))
    return 0
