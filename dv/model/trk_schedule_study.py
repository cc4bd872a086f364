#!/usr/bin/env python3
"""Slotted-schedule studies on the tracker model"""
import argparse
import copy
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from xt_code import CodeConfig  # noqa: E402
from xt_ingress import requantize  # noqa: E402
from xt_trk_float import phase_error  # noqa: E402
from xt_trk_model import (LOST, MASK32, PULL, RESET_CN0_THR, RESET_FREQ_THR, RESET_GAINS,  # noqa: E402
                          RESET_LOCK_COUNT, RESET_PERIODS, RESET_PLL_THR, TRACK, Settings, Tracker, handoff_context,
                          signed, steady_rate)
from xt_trk_signal import TrackSignal, generate  # noqa: E402

FRAME = 36000
SLOT = 4500
REQUANT_SHIFT = 4
# Gains of the studies at -10 dB
NOISE_GAINS = RESET_GAINS
# Code Doppler per carrier cycle, a 20 Mchip/s code on a 2 GHz carrier
AID_RATIO = 0.01
CODES = ((3, 17), (7, 18), (3, 20), (5, 17), (1, 18), (3, 17), (7, 18), (3, 20))
# Slots a link holds track before its dumps count as settled
SETTLE_SLOTS = 4
HOLD_SLOTS = 20
# Settings of one long slot: code lock after 2 dumps, carrier lock after one agreeing block, gate from block 2
LONG_LOCK_COUNT = 0x1102
LONG_FREQ_THR = (RESET_FREQ_THR & ~0x0F000000) | (2 << 24)


def both_thresholds(value):
    """TRK_CN0_THR word with one code lock threshold for pull-in and track."""
    return ((value & 0xFFFF) << 16) | (value & 0xFFFF)


def link_code(link):
    taps = sum(1 << (t - 1) for t in CODES[link % len(CODES)])
    degree = CODES[link % len(CODES)][-1]
    return CodeConfig(taps, degree, 1 + 37 * link, (1 << degree) - 1)


class Link:
    """Signal, settings and slot history of one link."""

    def __init__(self, number, sig, settings):
        self.number = number
        self.sig = sig
        self.settings = settings
        self.slots = []


def make_settings(periods=RESET_PERIODS, gains=RESET_GAINS, cn0_thr=RESET_CN0_THR, pll_thr=RESET_PLL_THR,
                  lock_count=RESET_LOCK_COUNT, freq_thr=RESET_FREQ_THR):
    return Settings(periods, gains, int(round(AID_RATIO * 2 ** 32)), pll_thr, cn0_thr, lock_count, freq_thr)


def make_links(count, amplitude, log2k=0, snr_db=None, seed=1, settings=None):
    """Links with their own codes, delays, Doppler and carrier phases."""
    rng = np.random.default_rng(seed)
    links = []
    for number in range(count):
        code = link_code(number)
        sig = TrackSignal(code, 1 << log2k, code_phase=float(rng.uniform(1000, code.length - 1000)),
                          fcw=float(rng.uniform(-3e-3, 3e-3)), aid_ratio=AID_RATIO,
                          carrier_phase=float(rng.uniform(0, 2 * np.pi)), amplitude=amplitude,
                          noise=snr_db is not None, snr_db=snr_db or 0.0, seed=seed * 16 + number)
        links.append(Link(number, sig, settings or make_settings()))
    return links


def hand_off(tracker, link, cap_time, log2n=10, phase_error_256=3, fcw_error=0):
    """Handoff pass over a 4-bit capture of the link's signal, with a residual as an acquisition leaves."""
    sig = link.sig
    code = sig.code
    log2k = int(np.log2(sig.k))
    count = 4 << (log2n + log2k)
    _, i8, q8 = generate(sig, count, cap_time)
    qi, _ = requantize(i8, REQUANT_SHIFT)
    qq, _ = requantize(q8, REQUANT_SHIFT)
    guess = int(round(sig.phase_at(cap_time) * 256)) + phase_error_256
    fcw = (int(round(sig.fcw * 2 ** 32)) + int(fcw_error)) & MASK32
    tracker.set_settings(link.number, link.settings)
    tracker.handoff(link.number, code, log2n, log2k, (guess // 256) % code.length, guess % 256, fcw, cap_time,
                    qi, qq)
    return tracker.state[link.number]


def code_error_256(link, dump):
    truth = link.sig.phase_at(dump["time"])
    estimate = dump["chip"] + dump["frac"] / 2.0 ** 32
    return 256 * phase_error(estimate, truth, link.sig.code.length)


def freq_error(link, pll_int):
    return signed(pll_int, 32) / 2 ** 32 - link.sig.fcw


def slot_samples(link, count, t0, present=True):
    """8-bit samples of a slot; without the signal only its noise remains."""
    sig = link.sig
    if present:
        return generate(sig, count, t0)[1:]
    saved = sig.amplitude
    sig.amplitude = 0.0 if sig.noise else saved
    if sig.noise:
        rng = np.random.default_rng([sig.seed, int(t0)])
        sigma = saved / np.sqrt(10.0 ** (sig.snr_db / 10.0)) / np.sqrt(2.0)
        x = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * sigma
        sig.amplitude = saved
        i8 = np.clip(np.round(x.real), -128, 127).astype(np.int8)
        q8 = np.clip(np.round(x.imag), -128, 127).astype(np.int8)
        return i8, q8
    return np.zeros(count, dtype=np.int8), np.zeros(count, dtype=np.int8)


def serve(tracker, link, count, t0, r, present=True):
    i8, q8 = slot_samples(link, count, t0, present)
    dumps = tracker.live_slot(link.number, i8, q8, t0) or []
    ctx = tracker.ctx[link.number]
    for dump in dumps:
        dump["error"] = code_error_256(link, dump)
    link.slots.append({"round": r, "t0": t0, "count": count, "state": tracker.state[link.number], "dumps": dumps,
                       "carrier_lock": ctx.carrier_lock, "code_lock": ctx.code_lock, "cn0": signed(ctx.cn0, 16),
                       "gate": ctx.gate, "sched": ctx.sched, "carrier_count": ctx.carrier_count, "slots": ctx.slots,
                       "pll_int": ctx.pll_int, "freq": signed(ctx.freq, 32), "skipped": ctx.skipped,
                       "present": present})


def run_turns(tracker, links, rounds, start, slot=SLOT, frame=FRAME, lengths=None, present=None, report=None):
    """Slots of every link in turn; lengths(link, round) and present(link, round) vary the schedule."""
    for r in range(rounds):
        for index, link in enumerate(links):
            t0 = start + r * frame + index * (frame // len(links))
            count = lengths(link.number, r) if lengths else slot
            serve(tracker, link, count, t0, r, present(link.number, r) if present else True)
        if report:
            report(r)


def start_links(tracker, links, start, frame, residual, seed, log2n=10):
    """Hand every link off from a capture in its own slot one frame before the live slots."""
    rng = np.random.default_rng(seed + 100)
    for index, link in enumerate(links):
        cap_time = start - frame + index * (frame // len(links))
        error = int(rng.uniform(-1, 1) * residual * 2 ** 32)
        state = hand_off(tracker, link, cap_time, log2n=log2n, fcw_error=error)
        print("  link %d: Doppler %+.3e cycle per sample, handoff residual %+.2e, state %d after the pass" % (
            link.number, link.sig.fcw, error / 2 ** 32, state))


def progress(links, every, rounds):
    def report(r):
        if r % every and r != rounds - 1:
            return
        parts = []
        for link in links:
            s = link.slots[-1]
            errors = [abs(d["error"]) for d in s["dumps"]]
            parts.append("%d%s%s %+.0e %.2f" % (s["state"], "c" if s["carrier_lock"] else "-",
                                                 "k" if s["code_lock"] else "-", freq_error(link, s["pll_int"]),
                                                 max(errors) if errors else -1))
        print("  round %3d: %s" % (r, " | ".join(parts)), flush=True)
    return report


def locked(slot):
    return slot["state"] == TRACK and slot["carrier_lock"] and slot["code_lock"]


def summarize(links, tolerance=1.0):
    """Per link: first slot in track, slots held, lock losses after it and worst error once settled."""
    ok = True
    worst_all = 0.0
    rms = []
    for link in links:
        slots = link.slots
        first = next((n for n, s in enumerate(slots) if locked(s)), None)
        if first is None:
            print("  link %d: never in state 3 with both locks" % link.number)
            ok = False
            continue
        after = slots[first:]
        held = sum(1 for s in after if locked(s))
        losses = sum(1 for s in after if not locked(s))
        settled = [d["error"] for s in slots[first + SETTLE_SLOTS:] for d in s["dumps"] if d["terms"] is not None]
        worst = max((abs(e) for e in settled), default=float("nan"))
        worst_all = max(worst_all, worst) if settled else worst_all
        rms.extend(settled)
        good = losses == 0 and held >= HOLD_SLOTS + 1 and settled and worst <= tolerance
        ok = ok and bool(good)
        print("  link %d: track with both locks from slot %d, held %d slots, %d slots without, settled dumps %d, "
              "worst %.3f/256 chip, rms %.3f/256%s" % (link.number, first, held, losses, len(settled), worst,
                                                       float(np.sqrt(np.mean(np.square(settled)))) if settled else 0,
                                                       "" if good else "  MISS"))
    value = float(np.sqrt(np.mean(np.square(rms)))) if rms else float("nan")
    return ok, worst_all, value


# Studies

def study_eight(args, snr=None, amplitude=96.0, gains=RESET_GAINS, rounds=60, settings=None):
    settings = settings or make_settings(gains=gains)
    print("eight links in turn, slot %d of every %d samples, %g LSB, %s, %s" % (
        SLOT, FRAME, amplitude, "noise-free" if snr is None else "%g dB per sample" % snr, settings))
    links = make_links(8, amplitude, snr_db=snr, seed=args.seed, settings=settings)
    tracker = Tracker()
    start = 1_000_000
    start_links(tracker, links, start, FRAME, 1e-4, args.seed)
    run_turns(tracker, links, rounds, start, report=progress(links, 10, rounds))
    ok, worst, rms = summarize(links, 1.0 if snr is None else 1e9)
    print("eight links, %s: %s, worst settled error %.3f/256 chip, rms %.3f/256 chip" % (
        "noise-free" if snr is None else "%g dB" % snr, "every link tracked and held" if ok else "MISSED", worst,
        rms))
    return ok


def study_two(args, snr, amplitude, gains, settings=None, rounds=60):
    settings = settings or make_settings(gains=gains)
    print("two links in turn, slot %d of every %d samples, %g LSB, %s, %s" % (
        SLOT, 2 * SLOT, amplitude, "noise-free" if snr is None else "%g dB per sample" % snr, settings))
    links = make_links(2, amplitude, snr_db=snr, seed=args.seed + 1, settings=settings)
    tracker = Tracker()
    start = 1_000_000
    start_links(tracker, links, start, 2 * SLOT, 1e-4, args.seed)
    run_turns(tracker, links, rounds, start, frame=2 * SLOT, report=progress(links, 15, rounds))
    ok, worst, rms = summarize(links, 1.0 if snr is None else 1e9)
    print("two links: %s, worst settled error %.3f/256 chip, rms %.3f/256 chip" % (
        "both tracked and held" if ok else "MISSED", worst, rms))
    return ok


# Slot lengths that end 1 to 200 samples after a period boundary (left out) or 300 to 700 after it (weighted)
UNEVEN_TAILS = (1, 37, 200, 300, 5, 700, 100, 255, 256, 511)


def study_uneven(args, snr, amplitude, gains):
    print("two links in turn, slots of 4,096 samples plus a tail, %g LSB, %s, gains 0x%08x" % (
        amplitude, "noise-free" if snr is None else "%g dB per sample" % snr, gains))
    settings = make_settings(gains=gains)
    links = make_links(2, amplitude, snr_db=snr, seed=args.seed + 2, settings=settings)
    tracker = Tracker()
    start = 1_000_000
    frame = 2 * 4900
    start_links(tracker, links, start, frame, 1e-4, args.seed)
    rounds = 60

    def lengths(number, r):
        return 4096 + UNEVEN_TAILS[(r + 3 * number) % len(UNEVEN_TAILS)]

    run_turns(tracker, links, rounds, start, frame=frame, lengths=lengths, report=progress(links, 15, rounds))
    ok = True
    for link in links:
        expected = 0
        weighted = 0
        for slot in link.slots:
            for dump in slot["dumps"]:
                if not dump["full"]:
                    if dump["terms"] is None:
                        expected += 1
                    else:
                        weighted += 1
        skipped = link.slots[-1]["skipped"]
        print("  link %d: %d short dumps left out, skipped reads %d; %d short dumps weighted" % (
            link.number, expected, skipped, weighted))
        ok = ok and skipped == min(255, expected)
    good, worst, rms = summarize(links, 1.0 if snr is None else 1e9)
    ok = ok and good
    print("uneven slots: %s, worst settled error %.3f/256 chip, rms %.3f/256 chip" % (
        "short dumps counted, lock held" if ok else "MISSED", worst, rms))
    return ok


def study_loss(args, snr, amplitude, gains, gaps=(1, 2, 4, 8)):
    print("lock loss and fallback, eight links in turn, link 3 without signal for some slots, %g LSB, %s" % (
        amplitude, "noise-free" if snr is None else "%g dB per sample" % snr))
    ok = True
    for missing in gaps:
        links = make_links(8, amplitude, snr_db=snr, seed=args.seed, settings=make_settings(gains=gains))
        tracker = Tracker()
        start = 1_000_000
        rng_seed = args.seed
        rng = np.random.default_rng(rng_seed + 100)
        for index, link in enumerate(links):
            hand_off(tracker, link, start - FRAME + index * (FRAME // 8),
                     fcw_error=int(rng.uniform(-1, 1) * 1e-4 * 2 ** 32))
        settle = 30 if snr is None else 110
        rounds = settle + missing + 40

        def present(number, r):
            return number != 3 or not settle <= r < settle + missing

        run_turns(tracker, links, rounds, start, present=present)
        link = links[3]
        before = link.slots[settle - 1]
        states = "".join(str(s["state"]) for s in link.slots[settle - 1:settle + missing + 12])
        gone = [s for s in link.slots[settle:settle + missing]]
        fell_carrier = next((n for n, s in enumerate(gone) if not s["carrier_lock"]), None)
        back = next((n for n, s in enumerate(link.slots[settle + missing:]) if locked(s)), None)
        lost = any(s["state"] == LOST for s in link.slots[settle:])
        print("  %d slots without signal: before %s, carrier lock %s, %s, back in track %s; states %s" % (
            missing, "track" if locked(before) else "not in track",
            "held" if fell_carrier is None else "fell in missing slot %d" % fell_carrier,
            "code lock lost (state 4)" if lost else "code lock held",
            "never" if back is None else "%d slots after the signal returned" % back, states))
        others = all(locked(s) for other in links if other.number != 3 for s in other.slots[settle:])
        if not others:
            print("  another link left track")
        ok = ok and locked(before) and others and (lost or back is not None)
    print("lock loss and fallback: %s" % ("as expected" if ok else "MISSED"))
    return ok


def study_pull(args, gains=RESET_GAINS, t_pull=10, slot=SLOT, frame=FRAME, rounds=40):
    """Handoff at the acquisition's coarsest step with the residual at plus and minus half a step."""
    print("pull-in at the acquisition's steps: step 2^32/(2NK), residual +-half a step, live slot %d of every %d, "
          "t_pull %d, gains 0x%08x" % (slot, frame, t_pull, gains))
    ok = True
    worst_slots = 0
    for log2n in (10, 12, 13):
        for log2k in (0, 1, 2):
            if log2n + log2k > 14:
                continue
            step = (1 << 32) >> (1 + log2n + log2k)
            for sign in (1, -1):
                # Move the code lock threshold with the pull-in period, as the noise level of cn0 moves
                settings = make_settings(periods=(2 << 16) | (t_pull << 8) | 10, gains=gains,
                                         cn0_thr=both_thresholds(signed(RESET_CN0_THR, 16) - 16 * (t_pull - 10)))
                links = make_links(1, 96.0, log2k=log2k, seed=args.seed + log2n + 4 * log2k, settings=settings)
                link = links[0]
                tracker = Tracker()
                start = 2_000_000
                cap_time = start - frame
                # Largest residual the acquisition leaves: half the step, less one unit
                error = sign * (step // 2 - 1)
                state = hand_off(tracker, link, cap_time, log2n=log2n, fcw_error=error)
                after_pass = freq_error(link, tracker.ctx[0].pll_int)
                run_turns(tracker, links, rounds, start, slot=slot, frame=frame)
                first = next((n for n, s in enumerate(link.slots) if locked(s)), None)
                steady = next((n for n in range(len(link.slots)) if all(locked(s) for s in link.slots[n:])), None)
                good = state in (PULL, TRACK) and steady is not None and len(link.slots) - steady >= HOLD_SLOTS
                ok = ok and good
                if steady is not None:
                    worst_slots = max(worst_slots, steady + 1)
                print("  N %5d K %d step %.3e residual %+.3e: pass ends in state %d, %+.1e left, track from live "
                      "slot %s, for good from slot %s%s" % (
                          1 << log2n, 1 << log2k, step / 2 ** 32, error / 2 ** 32, state, after_pass,
                          "never" if first is None else first, "never" if steady is None else steady,
                          "" if good else "  MISS"), flush=True)
    print("pull-in: %s, in track for good within %d live slots" % (
        "every case tracked and held" if ok else "MISSED", worst_slots))
    return ok


def study_long(args, gains=RESET_GAINS, t_pull=12, slot=400_000, gap=0):
    """One long live slot after a handoff at the acquisition's coarsest step, residual at +-half a step."""
    print("pull-in within one live slot of %d samples, %d samples after the pass, t_pull %d, gains 0x%08x" % (
        slot, gap, t_pull, gains))
    ok = True
    for log2n in (10, 12, 13):
        for log2k in (0, 1, 2):
            if log2n + log2k > 14:
                continue
            step = (1 << 32) >> (1 + log2n + log2k)
            for sign in (1, -1):
                # Commit the lower code lock threshold that the longer period needs, and lock decisions that
                # fit the six blocks of 16 pairs of the slot
                settings = make_settings(periods=(2 << 16) | (t_pull << 8) | 10, gains=gains,
                                         cn0_thr=both_thresholds(signed(RESET_CN0_THR, 16) - 16 * (t_pull - 10)),
                                         lock_count=LONG_LOCK_COUNT,
                                         freq_thr=LONG_FREQ_THR)
                link = make_links(1, 96.0, log2k=log2k, seed=args.seed + log2n + 4 * log2k, settings=settings)[0]
                tracker = Tracker()
                cap_time = 1_000_000
                hand_off(tracker, link, cap_time, log2n=log2n, fcw_error=sign * (step // 2 - 1))
                start = cap_time + (4 << (log2n + log2k)) + gap
                serve(tracker, link, slot, start, 0)
                dumps = link.slots[-1]["dumps"]
                first = next((n for n, d in enumerate(dumps) if d["state_after"] == TRACK), None)
                good = tracker.state[0] == TRACK
                ok = ok and good
                print("  N %5d K %d residual %+.3e: track from dump %s of %d, state %d at the end, %+.1e left%s" % (
                    1 << log2n, 1 << log2k, sign * step / 2 ** 33, "never" if first is None else first, len(dumps),
                    tracker.state[0], freq_error(link, tracker.ctx[0].pll_int), "" if good else "  MISS"),
                    flush=True)
    print("long slot: %s" % ("every case in track at the end" if ok else "MISSED"))
    return ok


def noise_context(code, log2k, settings, state):
    ctx = handoff_context(code, log2k, 100, 0, 0, 0, settings)
    ctx.state = state
    ctx.coarse = 0
    ctx.carrier_lock = int(state == TRACK)
    return ctx


def study_noise(args, sigmas=(8.0, 30.0, 90.0), gains=RESET_GAINS):
    """C/N0 and indicator on noise alone at every pull-in period, against both code lock thresholds."""
    reset = make_settings()
    print("noise alone: C/N0 estimate and indicator at the reset settings (t from 8 to 12), code lock thresholds "
          "%d in pull-in and %d in track" % (reset.cn0_pull, reset.cn0_thr))
    worst = -1 << 15
    for t in (8, 9, 10, 11, 12):
        for sigma in sigmas:
            settings = make_settings(periods=(2 << 16) | (t << 8) | max(10, t), gains=gains,
                                     cn0_thr=both_thresholds(0x8000))
            tracker = Tracker()
            tracker.set_settings(0, settings)
            code = link_code(0)
            tracker.ctx[0] = noise_context(code, 0, settings, PULL if t < 10 else TRACK)
            tracker.state[0] = tracker.ctx[0].state
            rng = np.random.default_rng(args.seed + t)
            values, inds, freqs = [], [], []
            time = 0
            for _ in range(400):
                count = 8 << t
                x = np.clip(np.round(rng.standard_normal((2, count)) * sigma), -128, 127).astype(np.int8)
                tracker.live_slot(0, x[0], x[1], time + 1)
                time += count
                ctx = tracker.ctx[0]
                values.append(signed(ctx.cn0, 16))
                inds.append(ctx.gate)
                freqs.append(abs(signed(ctx.freq, 32)))
            values = np.array(values[20:])
            worst = max(worst, int(values.max()))
            above_pull = np.mean(values >= reset.cn0_pull) * 100
            above = np.mean(values >= reset.cn0_thr) * 100
            below = np.mean(np.array(freqs[20:]) < RESET_FREQ_THR) * 100
            print("  t %2d, sigma %5.1f LSB: cn0 mean %.1f (30 - 16t is %d), highest %d, %.1f %% at or above %d, "
                  "%.1f %% at or above %d; ind mean %.0f, lowest %d; |freq| median %.0f, %.1f %% below "
                  "TRK_FREQ_THR" % (
                      t, sigma, np.mean(values), 30 - 16 * t, values.max(), above_pull, reset.cn0_pull, above,
                      reset.cn0_thr, np.mean(inds[20:]), min(inds[20:]), np.median(freqs[20:]), below), flush=True)
    print("noise alone: highest C/N0 estimate %d" % worst)
    return worst


DISAPPEAR_CASES = ((None, 8.0), (None, 30.0), (None, 90.0), (-10.0, None), (None, 0.0), (-10.0, None))


def study_disappear(args, cn0_thr, lock_count=RESET_LOCK_COUNT, gains=RESET_GAINS):
    """Dumps from the last slot with signal to code lock loss, eight links in turn, at the reset settings."""
    print("signal disappears: dumps to code lock loss, TRK_CN0_THR %d, TRK_LOCK_COUNT %d" % (
        signed(cn0_thr, 16), lock_count & 0xFF))
    worst = 0
    for trial, (snr, sigma) in enumerate(DISAPPEAR_CASES):
        amplitude = 96.0 if snr is None else 32.0
        links = make_links(8, amplitude, snr_db=snr, seed=args.seed + trial,
                           settings=make_settings(gains=gains, cn0_thr=cn0_thr, lock_count=lock_count))
        tracker = Tracker()
        start = 1_000_000
        rng = np.random.default_rng(args.seed + trial + 100)
        for index, link in enumerate(links):
            hand_off(tracker, link, start - FRAME + index * (FRAME // 8),
                     fcw_error=int(rng.uniform(-1, 1) * 1e-4 * 2 ** 32))
        settle = 30 if snr is None else 110
        # Without the signal, slots of noise (sigma 30 LSB when noise-free before) or of the link's own noise
        if snr is None:
            for link in links:
                link.sig.noise, link.sig.snr_db = False, 0.0
        run_turns(tracker, links, settle, start)
        link = links[3]
        was = link.slots[-1]
        count = 0
        for r in range(settle, settle + 40):
            t0 = start + r * FRAME + 3 * (FRAME // 8)
            if snr is None:
                rng2 = np.random.default_rng([trial, r])
                x = np.clip(np.round(rng2.standard_normal((2, SLOT)) * sigma), -128, 127).astype(np.int8)
                dumps = tracker.live_slot(3, x[0], x[1], t0) or []
            else:
                i8, q8 = slot_samples(link, SLOT, t0, present=False)
                dumps = tracker.live_slot(3, i8, q8, t0) or []
            fell = None
            for dump in dumps:
                if dump["terms"] is not None and dump["full"]:
                    count += 1
                if dump["state_after"] == LOST:
                    fell = count
                    break
            if fell is not None or tracker.state[3] == LOST:
                break
        state = tracker.state[3]
        worst = max(worst, count)
        print("  trial %d (%s): before state %d cn0 %d; code lock lost after %d full dumps, state %d" % (
            trial, "noise-free, then noise of %g LSB" % sigma if snr is None else "-10 dB, then its noise alone",
            was["state"], was["cn0"], count, state), flush=True)
    print("signal disappears: code lock lost within %d full dumps" % worst)
    return worst


# Slots with the signal before it vanishes in the pull-in loss study, and the dumps allowed after it
VANISH_AFTER = 3
VANISH_DUMPS = 96


def vanish_trial(task):
    """One link at -10 dB pulling in whose signal vanishes; returns full dumps to code lock loss, or None."""
    seed, t_pull, word, rounds = task
    settings = make_settings(periods=(2 << 16) | (t_pull << 8) | 10, cn0_thr=word)
    link = make_links(8, 32.0, snr_db=-10.0, seed=seed, settings=settings)[3]
    tracker = Tracker()
    start = 1_000_000
    rng = np.random.default_rng(seed + 100)
    hand_off(tracker, link, start - FRAME + 3 * (FRAME // 8), fcw_error=int(rng.uniform(-1, 1) * 1e-4 * 2 ** 32))
    for r in range(VANISH_AFTER):
        serve(tracker, link, SLOT, start + r * FRAME + 3 * (FRAME // 8), r)
    if tracker.state[3] != PULL:
        return seed, "state %d" % tracker.state[3]

    # Count the full dumps of noise alone up to the loss
    count = 0
    for r in range(VANISH_AFTER, VANISH_AFTER + rounds):
        t0 = start + r * FRAME + 3 * (FRAME // 8)
        i8, q8 = slot_samples(link, SLOT, t0, present=False)
        for dump in tracker.live_slot(3, i8, q8, t0) or []:
            if dump["terms"] is not None and dump["full"]:
                count += 1
            if dump["state_after"] == LOST:
                return seed, count
    return seed, None


def study_pullin_loss(args, t_pulls=(8, 9), rounds=60):
    """Signal vanishing in pull-in at -10 dB: full dumps to code lock loss at the reset thresholds, and with
    the tracking threshold also in pull-in."""
    reset = make_settings()
    words = ((RESET_CN0_THR, "reset, %d in pull-in" % reset.cn0_pull),
             (both_thresholds(RESET_CN0_THR), "%d in pull-in as in track" % reset.cn0_thr))
    print("signal vanishes in pull-in: link 3 at -10 dB per sample, signal for %d slots of %d in every %d, then its "
          "noise alone, %d trials, TRK_LOCK_COUNT %d" % (VANISH_AFTER, SLOT, FRAME, args.trials,
                                                       reset.lock_count), flush=True)
    ok = True
    with Pool(max(1, args.jobs)) as pool:
        for t_pull in t_pulls:
            for word, name in words:
                tasks = [(seed, t_pull, word, rounds) for seed in range(args.seed, args.seed + args.trials)]
                results = [count for _, count in pool.imap(vanish_trial, tasks)]
                skipped = [c for c in results if isinstance(c, str)]
                counts = np.array([c if c is not None else 1 << 20 for c in results if not isinstance(c, str)])
                held = int(np.sum(counts == 1 << 20))
                late = int(np.sum(counts > VANISH_DUMPS))
                print("  t_pull %d, TRK_CN0_THR 0x%08x (%s): lost after %d full dumps median, %d at 90 %%, %d at "
                      "99 %%, worst %s; %d of %d trials later than %d dumps, %d held lock for %d slots, %d not in "
                      "pull-in when it vanished" % (
                          t_pull, word, name, np.median(counts), np.percentile(counts, 90),
                          np.percentile(counts, 99), "held" if held else int(counts.max()), late, len(counts),
                          VANISH_DUMPS, held, rounds, len(skipped)), flush=True)
                if word == RESET_CN0_THR:
                    ok = ok and late == 0 and not skipped
    print("signal vanishes in pull-in: %s" % (
        "lost within %d full dumps in every trial at the reset thresholds" % VANISH_DUMPS if ok else "MISSED"))
    return ok


def trace_line(number, slot, link, spacing):
    """One slot of a moved link: locks, indicator, gate, schedule, carried phase and integrator steps."""
    first = slot["dumps"][0]["terms"] if slot["dumps"] else None
    blocks = [d["terms"] for d in slot["dumps"] if d["terms"] is not None and d["terms"].get("block")]
    fll = sum(b["fll_step"] for b in blocks)
    measured = ",".join("%+.2f" % (b["measured"] / spacing) for b in blocks) or "-"
    if first is None:
        carried = "left out"
    else:
        carried = "phi %+.3f %s" % (first["phi"] / 65536.0, "slot-rate %+.2f" % (first["int_step"] / spacing)
                                    if first["slot_rate"] and first["take"] else "refused")
    return ("    slot %3d: state %d, carrier lock %d count %d, indicator %+.2f n %2d, gate %d sched %d, %s, "
            "block %s, FLL %+.2f, integrator %+.2f spacings off" % (
                number, slot["state"], slot["carrier_lock"], slot["carrier_count"], slot["freq"] / spacing,
                slot["slots"], slot["gate"], slot["sched"], carried, measured, fll / spacing,
                freq_error(link, slot["pll_int"]) * 2 * FRAME))


def false_lock_seed(task):
    """Every move of one noise seed from one settled schedule; returns the figures and trace of each case."""
    seed, snr, spacings, settle, rounds, link_number, trace = task
    amplitude = 96.0 if snr is None else 32.0
    links = make_links(8, amplitude, snr_db=snr, seed=seed, settings=make_settings())
    tracker = Tracker()
    start = 1_000_000
    start_links_quiet(tracker, links, start, FRAME, 1e-4, seed)
    run_turns(tracker, links, settle, start)
    tracker.dumps = []
    spacing = (1 << 32) / (2 * FRAME)
    cases = []
    for moved in spacings:
        for sign in (1, -1):
            case_tracker = copy.deepcopy(tracker)
            case_links = copy.deepcopy(links)
            link = case_links[link_number]
            before = link.slots[-1]
            ctx = case_tracker.ctx[link_number]
            alias = sign * moved * (1 << 32) // (2 * FRAME)
            ctx.pll_int = (ctx.pll_int + alias) & MASK32
            ctx.rate0 = steady_rate(ctx.pll_int, ctx.log2k, link.settings.aid)
            run_turns(case_tracker, case_links, rounds, start + settle * FRAME)
            after = link.slots[settle:]
            cleared = next((n for n, slot in enumerate(after) if not slot["carrier_lock"]), None)
            back = wrong = None
            if cleared is not None:
                near = [abs(freq_error(link, slot["pll_int"])) < 1.0 / (4 * FRAME) for slot in after]
                back = next((n for n in range(cleared, len(after))
                             if all(locked(slot) and near[m] for m, slot in enumerate(after[n:n + 10], n))), None)
                wrong = next((n for n in range(cleared, len(after)) if after[n]["carrier_lock"] and not near[n]),
                             None)
            lines = [trace_line(n + 1, slot, link, spacing) for n, slot in enumerate(after)] if trace else []
            cases.append({"seed": seed, "move": sign * moved, "alias": alias, "before": locked(before),
                          "cleared": cleared, "back": back, "wrong": wrong,
                          "end": freq_error(link, after[-1]["pll_int"]),
                          "states": "".join(str(slot["state"]) for slot in after[:70]), "trace": lines})
    return seed, cases


def study_false_lock(args, snr=None, settle=None, rounds=100, link_number=3):
    """A tracked link moved a whole number of alias spacings 1/(2G) off, its phase lined up at every slot start."""
    seeds = [args.seed] if snr is None else args.seeds
    settle = settle or (40 if snr is None else 80)
    print("false lock: link %d of eight in turn moved %s alias spacings 1/(2G) off after %d rounds, both signs, %s, "
          "seeds %s, %s" % (link_number, ",".join(str(n) for n in args.spacings), settle,
                            "noise-free" if snr is None else "%g dB per sample" % snr,
                            ",".join(str(seed) for seed in seeds), make_settings()), flush=True)
    tasks = [(seed, snr, args.spacings, settle, rounds, link_number, args.trace) for seed in seeds]
    worst_clear = worst_back = 0
    wrong_count = missed = 0
    ok = True
    with Pool(max(1, args.jobs)) as pool:
        for seed, cases in pool.imap(false_lock_seed, tasks):
            for case in cases:
                cleared, back, wrong = case["cleared"], case["back"], case["wrong"]
                good = case["before"] and cleared is not None and back is not None and wrong is None
                ok = ok and good
                missed += not good
                wrong_count += wrong is not None
                if cleared is not None:
                    worst_clear = max(worst_clear, cleared + 1)
                if back is not None:
                    worst_back = max(worst_back, back + 1)
                print("  seed %2d, %+d spacings (%+.2e): before %s, carrier lock cleared in slot %s, back in track at "
                      "the true frequency from slot %s, %s, frequency error at the end %+.1e; states %s%s" % (
                          seed, case["move"], case["alias"] / 2 ** 32, "in track" if case["before"] else "NOT in track",
                          "never" if cleared is None else cleared + 1, "never" if back is None else back + 1,
                          "no lock at a wrong alias" if wrong is None else "carrier lock at a wrong alias in slot %d"
                          % (wrong + 1), case["end"], case["states"], "" if good else "  MISS"), flush=True)
                for line in case["trace"]:
                    print(line)
    print("false lock, %s: %d cases, carrier lock cleared within %d slots, back in track within %d slots, %d with "
          "carrier lock at a wrong alias, %d missed" % ("noise-free" if snr is None else "%g dB" % snr,
                                                        2 * len(args.spacings) * len(seeds), worst_clear, worst_back,
                                                        wrong_count, missed), flush=True)
    return ok


def start_links_quiet(tracker, links, start, frame, residual, seed, log2n=10):
    """Hand every link off one frame before the live slots, as start_links without the printout."""
    rng = np.random.default_rng(seed + 100)
    for index, link in enumerate(links):
        cap_time = start - frame + index * (frame // len(links))
        hand_off(tracker, link, cap_time, log2n=log2n, fcw_error=int(rng.uniform(-1, 1) * residual * 2 ** 32))


# Settings under noise over several seeds

def link_figures(link, lost, frame):
    """First slot in track, slots out of it afterwards, lock losses, false-lock slots, settled code errors,
    and the block figures once in track: blocks, disagreeing blocks, gate closures, and the errors of each
    block's frequency measurement and of each slot's carried phase."""
    slots = link.slots
    first = next((n for n, s in enumerate(slots) if locked(s)), None)
    losses = sum(1 for t in lost if t[0] == link.number)
    changes = sum(1 for before, after in zip(slots, slots[1:]) if before["state"] != after["state"])
    closures = sum(1 for before, after in zip(slots, slots[1:]) if before["gate"] and not after["gate"])
    figures = {"first": first, "out": 0, "not_track": 0, "lost": losses, "false": 0, "held": 0,
               "worst": float("nan"), "rms": float("nan"), "freq": freq_error(link, slots[-1]["pll_int"]),
               "changes": changes, "closures": closures, "late_closures": 0, "blocks": 0, "disagree": 0,
               "meas_errors": [], "phases": []}
    if first is None:
        return figures
    after = slots[first:]
    # A Costas loop across slot gaps also settles a multiple of 1/(2*frame) away from the carrier
    false = sum(1 for s in after if s["state"] == TRACK and abs(freq_error(link, s["pll_int"])) > 1.0 / (4 * frame))
    held = next((n for n, s in enumerate(after) if not locked(s)), len(after))
    settled = [d["error"] for s in slots[first + SETTLE_SLOTS:] for d in s["dumps"] if d["terms"] is not None]
    figures.update({"out": sum(1 for s in after if not locked(s)),
                    "not_track": sum(1 for s in after if s["state"] != TRACK), "false": false, "held": held,
                    "worst": max((abs(e) for e in settled), default=float("nan")),
                    "rms": float(np.sqrt(np.mean(np.square(settled)))) if settled else float("nan"),
                    "late_closures": sum(1 for before, later in zip(after, after[1:])
                                         if before["gate"] and not later["gate"])})
    # Per-block figures of a link in track: the block's measurement against the integrator's true error
    previous = slots[first - 1] if first else None
    for slot in after:
        for dump in slot["dumps"]:
            terms = dump["terms"]
            if terms is None:
                continue
            if dump["first"]:
                figures["phases"].append(terms["phi"] / 65536.0)
            if terms.get("block"):
                figures["blocks"] += 1
                figures["disagree"] += not terms["agrees"]
                if previous is not None:
                    truth = -freq_error(link, previous["pll_int"])
                    figures["meas_errors"].append(terms["measured"] / 2 ** 32 - truth)
        previous = slot
    return figures


def noise_seed(task):
    """Eight links at -10 dB per sample for one noise seed; returns the figures of every link."""
    seed, words, rounds = task
    settings = make_settings(*words)
    links = make_links(8, 32.0, snr_db=-10.0, seed=seed, settings=settings)
    tracker = Tracker()
    start = 1_000_000
    rng = np.random.default_rng(seed + 100)
    for index, link in enumerate(links):
        hand_off(tracker, link, start - FRAME + index * (FRAME // 8),
                 fcw_error=int(rng.uniform(-1, 1) * 1e-4 * 2 ** 32))
    run_turns(tracker, links, rounds, start)
    return seed, [link_figures(link, tracker.lost, FRAME) for link in links]


# Targets of the settings study: track within this many slots, then held for this many
TRACK_WITHIN = 30
HOLD_FOR = 100


def link_good(f, rounds):
    """In track within TRACK_WITHIN slots, and no slot out of it, no loss and no false lock for HOLD_FOR
    slots after."""
    return (f["first"] is not None and f["first"] < TRACK_WITHIN and f["held"] >= min(HOLD_FOR, rounds - f["first"])
            and f["lost"] == 0 and f["false"] == 0)


def normal_tail(x):
    """Probability that a unit normal variable exceeds x."""
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def study_settings(args):
    """One setting of every link: eight links at -10 dB over several seeds, then noise-free eight and two links."""
    words = (args.periods, args.noise_gains, args.cn0_thr, args.pll_thr, args.lock_count, args.freq_thr)
    settings = make_settings(*words)
    print("eight links at -10 dB per sample (32 LSB), slots of %d in every %d samples, handoff at N of 1,024, "
          "seeds %s, %d rounds, %s" % (SLOT, FRAME, ",".join(str(seed) for seed in args.seeds), args.rounds,
                                       settings), flush=True)
    tasks = [(seed, words, args.rounds) for seed in args.seeds]
    good_count = 0
    total = 0
    firsts, misses = [], []
    blocks = disagree = closures = left = 0
    meas_errors, phases = [], []
    with Pool(max(1, args.jobs)) as pool:
        for seed, figures in pool.imap(noise_seed, tasks):
            good = [link_good(f, args.rounds) for f in figures]
            good_count += sum(good)
            total += len(good)
            print("  seed %2d: %d of 8 links in track within %d slots and held for %d" % (
                seed, sum(good), TRACK_WITHIN, HOLD_FOR), flush=True)
            for number, (f, g) in enumerate(zip(figures, good)):
                left += f["first"] is not None and (f["held"] < min(HOLD_FOR, args.rounds - f["first"])
                                                    or f["lost"] > 0 or f["false"] > 0)
                firsts.append(f["first"] if f["first"] is not None else args.rounds)
                blocks += f["blocks"]
                disagree += f["disagree"]
                closures += f["late_closures"]
                meas_errors.extend(f["meas_errors"])
                phases.extend(f["phases"])
                line = ("    link %d: track from slot %s, held %d slots, %d slots without both locks, %d gate "
                        "closures in track, %d state changes, %d lock lost, %d slots in false lock, frequency "
                        "error %+.1e" % (number, "never" if f["first"] is None else f["first"], f["held"],
                                         f["out"], f["late_closures"], f["changes"], f["lost"], f["false"],
                                         f["freq"]))
                if not g:
                    misses.append("seed %d %s" % (seed, line.strip()))
                if args.verbose or not g:
                    print(line + ("" if g else "  MISS"), flush=True)
    firsts = np.array(firsts)
    sigma_meas = float(np.std(meas_errors)) if meas_errors else float("nan")
    sigma_phase = float(np.std(phases)) if phases else float("nan")
    floor_gain = 1.0 / settings.n_floor
    sigma_ind = sigma_meas * math.sqrt(floor_gain / (2.0 - floor_gain))
    threshold = settings.freq_thr / 2 ** 32
    spacing = 1.0 / (2 * FRAME)
    p_phase = 2 * normal_tail(settings.pll_thr / 65536.0 / sigma_phase)
    p_freq = 2 * normal_tail(threshold / sigma_ind)
    p_alias = normal_tail((spacing - threshold) / sigma_ind)
    print("settings study: %d of %d links in track within %d slots and held for %d slots after, %d links left "
          "track after reaching it" % (good_count, total, TRACK_WITHIN, HOLD_FOR, left))
    print("  first slot in track: median %d, worst %d; %d gate closures and %d disagreeing blocks of %d in "
          "track" % (int(np.median(firsts)), int(firsts.max()), closures, disagree, blocks))
    print("  per block in track: frequency measurement error %.2e rms, carried phase %.4f cycle rms; indicator "
          "at the floor gain 1/%d %.2e rms" % (sigma_meas, sigma_phase, settings.n_floor, sigma_ind))
    print("  probability per slot that a locked link disagrees: measured %.1e, from the noise %.1e (phase %.1e, "
          "indicator %.1e)" % (disagree / max(1, blocks), p_phase + p_freq, p_phase, p_freq))
    print("  probability per slot that a link one alias spacing off agrees, from the noise: %.1e" % p_alias)
    for miss in misses:
        print("  miss: " + miss)
    # At most two links may miss track within the slots, and none that reaches track may leave it
    results = {"eight links, -10 dB, seeds": good_count >= total - 2 and left == 0}
    # Give a long lock count the slots it needs to set carrier lock, and the held slots after it
    rounds = 60 + (args.lock_count & 0xFF) // 2
    results["eight links, noise-free"] = study_eight(args, settings=settings, rounds=rounds)
    results["two links, noise-free"] = study_two(args, None, 96.0, args.gains, settings=settings, rounds=rounds)
    return results


# cn0 against the SNR per sample

CN0_SNRS = (-16.0, -13.0, -10.0, -6.0, -3.0, 0.0)
# Fractional code delays in chips of the cases without code Doppler
CN0_FRACS = (0.0, 0.25, 0.5)
CN0_ROUNDS = 60
# The first live dump restarts dev from 0, and 40 updates at 1/8 bring it within 0.5 % of its level
CN0_SKIP_DUMPS = 40


def cn0_case(task):
    """Eight links at one SNR per sample; returns the cn0 of every settled full dump in track, of every full dump
    in pull-in and of every slot end in track, all after the first CN0_SKIP_DUMPS live full dumps of a link."""
    seed, snr, log2k, frac, sigma, words, rounds = task
    amplitude = sigma * math.sqrt(2.0 * 10.0 ** (snr / 10.0))
    settings = make_settings(*words)
    if frac is not None:
        settings.aid = 0
    links = make_links(8, amplitude, log2k=log2k, snr_db=snr, seed=seed, settings=settings)

    # Fix the delay and stop the code Doppler of the fixed cases
    if frac is not None:
        for link in links:
            link.sig.aid_ratio = 0.0
            link.sig.code_phase = math.floor(link.sig.code_phase) + frac

    tracker = Tracker()
    start = 1_000_000
    start_links_quiet(tracker, links, start, FRAME, 1e-4, seed)
    run_turns(tracker, links, rounds, start)

    # Keep the track readings from SETTLE_SLOTS after the first slot in track with both locks
    track, pull, ends = [], [], []
    count = 0
    for link in links:
        first = next((n for n, s in enumerate(link.slots) if locked(s)), None)
        count += first is not None
        live = iter(v.ctx for v in tracker.versions[link.number] if v.source == "live")
        dumps = 0
        for number, record in enumerate(link.slots):
            settled = first is not None and number >= first + SETTLE_SLOTS
            for dump in record["dumps"]:
                if not dump["written"]:
                    continue
                ctx = next(live)
                if not dump["full"]:
                    continue
                if dumps >= CN0_SKIP_DUMPS:
                    if ctx.state == PULL:
                        pull.append(signed(ctx.cn0, 16))
                    elif ctx.state == TRACK and settled:
                        track.append(signed(ctx.cn0, 16))
                dumps += 1
            if settled and dumps >= CN0_SKIP_DUMPS and record["state"] == TRACK:
                ends.append(record["cn0"])
    return task, count, track, pull, ends


def cn0_figures(values, threshold):
    """Mean, 1st and 99th percentile and the share below a threshold in percent, or NaN without readings."""
    if not values:
        return (float("nan"),) * 4
    return (float(np.mean(values)), float(np.percentile(values, 1)), float(np.percentile(values, 99)),
            100.0 * float(np.mean(np.array(values) < threshold)))


def study_cn0(args):
    """Mean cn0 of links in track against the SNR per sample, for the settings study's draw and for fixed
    fractional code delays without code Doppler."""
    words = (args.periods, args.noise_gains, args.cn0_thr, args.pll_thr, args.lock_count, args.freq_thr)
    settings = make_settings(*words)
    print("cn0 against the SNR per sample (signal power over complex noise power): eight links, slots of %d in "
          "every %d samples, noise %g LSB rms per component, %d rounds, seed %d, %s" % (
              SLOT, FRAME, args.sigma, CN0_ROUNDS, args.seed, settings), flush=True)
    cases = [(None, log2k) for log2k in (0, 1)] + [(frac, log2k) for log2k in (0, 1) for frac in CN0_FRACS]
    tasks = [(args.seed, snr, log2k, frac, args.sigma, words, CN0_ROUNDS)
             for frac, log2k in cases for snr in CN0_SNRS]
    rows = []
    with Pool(max(1, args.jobs)) as pool:
        for task, count, track, pull, ends in pool.imap(cn0_case, tasks):
            _, snr, log2k, frac, _, _, _ = task
            name = ("drawn" if frac is None else "frac %.2f" % frac) + ", K %d" % (1 << log2k)
            figures = cn0_figures(track, settings.cn0_thr)
            pull_figures = cn0_figures(pull, settings.cn0_pull)
            end = float(np.mean(ends)) if ends else float("nan")
            rows.append((name, snr, count, len(track)) + figures + (end,))
            print("  %+3.0f dB, %s: %d links in track; track (%d samples) %d readings, mean %.1f (%.2f dB), "
                  "1 %% %.0f, 99 %% %.0f, %.2f %% below %d, slot end %.1f; pull-in (%d samples) %d readings, mean "
                  "%.1f, 1 %% %.0f, 99 %% %.0f, %.2f %% below %d" % (
                      snr, name, count, 1 << settings.t, len(track), figures[0], 3.0103 * figures[0] / 16,
                      figures[1], figures[2], figures[3], settings.cn0_thr, end, 1 << settings.t_pull, len(pull),
                      pull_figures[0], pull_figures[1], pull_figures[2], pull_figures[3], settings.cn0_pull),
                  flush=True)

    # Table of the track readings, converted to dB beside the true SNR
    print("cn0 in track: case, SNR per sample (dB), links in track, readings, mean, mean in dB, difference (dB), "
          "1 %, 99 %, mean at slot end")
    for name, snr, count, readings, mean, low, high, _, end in rows:
        print("  %-12s %+5.0f %2d %6d %7.1f %7.2f %+6.2f %5.0f %5.0f %7.1f" % (
            name, snr, count, readings, mean, 3.0103 * mean / 16, 3.0103 * mean / 16 - snr, low, high, end))
    return rows


# Track loss: one link in track whose signal goes while its noise rises

LOSS_FRAME = 6000
LOSS_SLOT_START = 100
LOSS_AMPLITUDE = 96.0
LOSS_SIGMA = 4.0
LOSS_RISES = (0.0, 3.0, 6.0, 10.0, 14.0, 20.0, 26.0)
# Half the Doppler step of a search at N*K = 1,024
LOSS_DOPPLER = 1.0 / 4096
# Live slots a link may take to reach track, and slots of noise before a trial counts as held
LOSS_PULL_SLOTS = 60
LOSS_NOISE_SLOTS = 60


def loss_samples(sig, t0, count, removal, sigma, rng):
    """8-bit samples of a slot: the signal with its noise before sample time removal, noise of sigma after."""
    _, i8, q8 = generate(sig, count, t0)
    after = np.arange(t0, t0 + count) >= removal
    if after.any():
        n = int(after.sum())
        noise = np.clip(np.round(rng.standard_normal((2, n)) * sigma), -128, 127).astype(np.int8)
        i8[after], q8[after] = noise[0], noise[1]
    return i8, q8


def track_loss_trial(task):
    """Full dumps of noise from the removal of the signal to code lock loss, for one seed and rise in dB."""
    seed, rise, sigma_before, snr, doppler, fraction = task
    rng = np.random.default_rng([seed, 4500])
    code = CodeConfig()
    chips = float(rng.integers(1000, code.length - 1000))
    chips += float(rng.uniform(0, 1)) if fraction is None else fraction
    sig = TrackSignal(code, 1, code_phase=chips, fcw=float(rng.uniform(-doppler, doppler)),
                      carrier_phase=float(rng.uniform(0, 2 * np.pi)), amplitude=LOSS_AMPLITUDE, noise=True, snr_db=snr,
                      seed=seed)
    link = Link(0, sig, Settings())
    tracker = Tracker()
    base = 1_000_000
    hand_off(tracker, link, base - LOSS_FRAME + LOSS_SLOT_START, fcw_error=int(rng.uniform(-1, 1) * 1e-4 * 2 ** 32))

    # Serve slots with the signal until track with both locks
    frame = 0
    while frame < LOSS_PULL_SLOTS:
        t0 = base + frame * LOSS_FRAME + LOSS_SLOT_START
        serve(tracker, link, SLOT, t0, frame)
        frame += 1
        if locked(link.slots[-1]):
            break
    else:
        return task, None

    # Remove the signal 20,000 to 40,000 samples after the end of that slot
    removal = base + (frame - 1) * LOSS_FRAME + LOSS_SLOT_START + SLOT + int(rng.integers(20000, 40000))
    offset = (removal - base - LOSS_SLOT_START) % LOSS_FRAME
    inside = offset if 0 < offset < SLOT else None
    sigma = sigma_before * 10.0 ** (rise / 20.0)
    noise_rng = np.random.default_rng([seed, 4501, int(round(rise * 10))])

    # Count full dumps of noise up to the loss
    count = 0
    readings = []
    states = set()
    last = (removal - base - LOSS_SLOT_START) // LOSS_FRAME + LOSS_NOISE_SLOTS
    for frame in range(frame, last + 1):
        t0 = base + frame * LOSS_FRAME + LOSS_SLOT_START
        i8, q8 = loss_samples(sig, t0, SLOT, removal, sigma, noise_rng)
        written = len(tracker.versions[0])
        dumps = tracker.live_slot(0, i8, q8, t0) or []
        live = iter(v.ctx for v in tracker.versions[0][written:] if v.source == "live")
        for dump in dumps:
            ctx = next(live) if dump["written"] else None
            if dump["full"] and dump["time"] - dump["count"] >= removal:
                count += 1
                readings.append(signed(ctx.cn0, 16) if ctx else None)
                states.add(dump["state_after"])
            if dump["state_after"] == LOST:
                return task, (count, inside, readings, sorted(states))
    return task, (None, inside, readings, sorted(states))


def study_track_loss(args):
    """Signal removed from a link in track at the reset settings, anywhere in its slot schedule, with the noise
    raised as it goes: full dumps of noise to code lock loss, in a gap and inside a slot."""
    if args.sigma_before <= 0:
        raise SystemExit("track-loss: --sigma-before must be above 0")
    reset = Settings()
    snr = 10.0 * math.log10(LOSS_AMPLITUDE ** 2 / (2.0 * args.sigma_before ** 2))
    fraction = None if args.fraction < 0 else args.fraction
    print("signal removed in track: one link, default code, amplitude %g LSB with %g LSB rms per component "
          "(%.1f dB per sample), carrier within %.3g cycle per sample, no code Doppler, code delay %s, slots of %d "
          "samples at %d of every %d, reset settings (code lock thresholds %d in pull-in, %d in track, count %d), "
          "%d trials per rise from seed %d" % (
              LOSS_AMPLITUDE, args.sigma_before, snr, args.doppler,
              "drawn" if fraction is None else "%g chip past a whole chip" % fraction, SLOT, LOSS_SLOT_START,
              LOSS_FRAME, reset.cn0_pull, reset.cn0_thr, reset.lock_count, args.trials, args.seed), flush=True)
    worst = {"in a gap": -1, "inside a slot": -1}
    with Pool(max(1, args.jobs)) as pool:
        for rise in args.rises:
            tasks = [(seed, rise, args.sigma_before, snr, args.doppler, fraction)
                     for seed in range(args.seed, args.seed + args.trials)]
            gap, inside, held, untracked, fell = [], [], [], 0, 0
            for task, result in pool.imap(track_loss_trial, tasks):
                if result is None:
                    untracked += 1
                    continue
                count, where, readings, states = result
                fell += PULL in states
                if count is None:
                    held.append(task[0])
                    continue
                (gap if where is None else inside).append(count)
                if args.verbose:
                    print("    seed %d: %s, %d full dumps, states %s, cn0 %s" % (
                        task[0], "gap" if where is None else "sample %d of the slot" % where, count, states,
                        readings), flush=True)
            for name, counts in (("in a gap", gap), ("inside a slot", inside)):
                if counts:
                    values = np.bincount(counts)
                    spread = ", ".join("%d: %d" % (n, v) for n, v in enumerate(values) if v)
                    print("  rise %4.1f dB (%5.1f LSB), %-13s: %3d trials, lost after %d full dumps median, %d at "
                          "99 %%, worst %d (full dumps: trials %s)" % (
                              rise, args.sigma_before * 10 ** (rise / 20), name, len(counts),
                              np.percentile(counts, 50, method="higher"), np.percentile(counts, 99, method="higher"),
                              max(counts), spread), flush=True)
                    worst[name] = max(worst[name], max(counts))
            print("  rise %4.1f dB: %d trials fell back to pull-in before the loss, %d held lock for %d slots of "
                  "noise%s, %d never reached track" % (
                      rise, fell, len(held), LOSS_NOISE_SLOTS, " (seeds %s)" % held if held else "", untracked),
                  flush=True)
    print("signal removed in track: worst %d full dumps in a gap and %d inside a slot for rises up to %g dB" % (
        worst["in a gap"], worst["inside a slot"], max(args.rises)))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("study", nargs="*", default=["all"],
                        help="eight, eight-noise, two, uneven, loss, pull, long, noise, disappear, pullin-loss, "
                        "false-lock, settings, cn0, track-loss or all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gains", type=lambda v: int(v, 0), default=RESET_GAINS)
    parser.add_argument("--noise-gains", type=lambda v: int(v, 0), default=NOISE_GAINS)
    parser.add_argument("--cn0-thr", type=lambda v: int(v, 0), default=RESET_CN0_THR)
    parser.add_argument("--t-pull", type=int, default=10)
    parser.add_argument("--slot", type=int, default=SLOT, help="live slot of the pull-in study")
    parser.add_argument("--frame", type=int, default=FRAME, help="live slot period of the pull-in study")
    parser.add_argument("--gap", type=int, default=0, help="samples from the pass to the slot of the long study")
    parser.add_argument("--periods", type=lambda v: int(v, 0), default=RESET_PERIODS,
                        help="TRK_PERIODS of settings and cn0")
    parser.add_argument("--pll-thr", type=lambda v: int(v, 0), default=RESET_PLL_THR,
                        help="TRK_PLL_THR of settings and cn0")
    parser.add_argument("--lock-count", type=lambda v: int(v, 0), default=RESET_LOCK_COUNT, help="TRK_LOCK_COUNT of settings")
    parser.add_argument("--freq-thr", type=lambda v: int(v, 0), default=RESET_FREQ_THR,
                        help="TRK_FREQ_THR of settings")
    parser.add_argument("--seeds", type=lambda v: [int(x) for x in v.split(",")], default=list(range(1, 17)),
                        help="noise seeds of settings, comma separated")
    parser.add_argument("--rounds", type=int, default=130, help="rounds of settings at -10 dB")
    parser.add_argument("--jobs", type=int, default=4,
                        help="processes of settings, false-lock, cn0, pullin-loss and track-loss")
    parser.add_argument("--verbose", action="store_true",
                        help="print every link of settings and every trial of track-loss")
    parser.add_argument("--trials", type=int, default=256, help="trials of pullin-loss and track-loss")
    parser.add_argument("--rises", type=lambda v: [float(x) for x in v.split(",")], default=list(LOSS_RISES),
                        help="noise rises of track-loss in dB, comma separated")
    parser.add_argument("--doppler", type=float, default=LOSS_DOPPLER,
                        help="largest carrier offset of track-loss, cycles per sample")
    parser.add_argument("--fraction", type=float, default=0.0,
                        help="fractional code delay of track-loss in chips, or a negative value to draw it")
    parser.add_argument("--sigma-before", type=float, default=LOSS_SIGMA,
                        help="noise rms per component of track-loss while the signal is present, LSB")
    parser.add_argument("--spacings", type=lambda v: [int(x) for x in v.split(",")], default=[1, 2, 3],
                        help="alias spacings of false-lock, comma separated")
    parser.add_argument("--sigma", type=float, default=30.0, help="noise rms per component of cn0, LSB")
    parser.add_argument("--trace", action="store_true", help="print every slot of the moved link of false-lock")
    args = parser.parse_args()
    studies = args.study
    every = "all" in studies
    results = {}
    if every or "eight" in studies:
        results["eight links, noise-free"] = study_eight(args, gains=args.gains)
    if every or "eight-noise" in studies:
        results["eight links, -10 dB"] = study_eight(args, snr=-10.0, amplitude=32.0, gains=args.noise_gains,
                                                     rounds=160)
    if every or "two" in studies:
        results["two links, noise-free"] = study_two(args, None, 96.0, args.gains)
        results["two links, -10 dB"] = study_two(args, -10.0, 32.0, args.noise_gains)
    if every or "uneven" in studies:
        results["uneven slots, -10 dB"] = study_uneven(args, -10.0, 32.0, args.noise_gains)
    if every or "loss" in studies:
        results["lock loss, noise-free"] = study_loss(args, None, 96.0, args.gains)
    if every or "pull" in studies:
        results["pull-in"] = study_pull(args, gains=args.gains, t_pull=args.t_pull, slot=args.slot, frame=args.frame)
    if every or "long" in studies:
        results["long slot"] = study_long(args, gains=args.gains, gap=args.gap)
    if every or "noise" in studies:
        study_noise(args)
    if every or "disappear" in studies:
        study_disappear(args, args.cn0_thr)
    if every or "pullin-loss" in studies:
        results["signal lost in pull-in"] = study_pullin_loss(args)
    if every or "false-lock" in studies:
        results["false lock, noise-free"] = study_false_lock(args)
        results["false lock, -10 dB"] = study_false_lock(args, snr=-10.0)
    if "settings" in studies:
        results.update(study_settings(args))
    if "cn0" in studies:
        study_cn0(args)
    if "track-loss" in studies:
        study_track_loss(args)
    for name, ok in results.items():
        print("%-26s %s" % (name, "pass" if ok else "MISS"))


if __name__ == "__main__":
    main()
