#!/usr/bin/env python3
"""Write the stimulus, register script and expected records of a top-level tracking test"""
import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from xt_code import CodeConfig  # noqa: E402
from xt_ingress import capture_length, requantize  # noqa: E402
from xt_model import Acquisition, check_job, correlate, coverage, wipe_stream  # noqa: E402
from xt_trk_model import (HANDOFF, LOST, MASK32, OFF, PULL, RESET_FREQ_THR, RESET_LOCK_COUNT,  # noqa: E402
                          RESET_PLL_THR, TRACK, Context, Settings, Tracker, measurement, propagate)
from xt_trk_signal import TrackSignal, generate, noise_only  # noqa: E402
from trk_schedule_study import LONG_FREQ_THR, LONG_LOCK_COUNT  # noqa: E402

# Registers
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
REQUANT = 0x010
TRK_DROPS = 0x02C
TRK_OVERLAPS = 0x030
TRK_CMD = 0x034
TRK_TRACKED = 0x038
JOB_CTRL = 0x200
TRK_PERIODS, TRK_GAINS, TRK_AID, TRK_PLL_THR, TRK_CN0_THR, TRK_LOCK_COUNT, TRK_STATUS = 0, 4, 8, 12, 16, 20, 24
TRK_FREQ_THR = 28
JOB_ACCEPTED = 0x101

IRQ_DETECTED, IRQ_REJECTED, IRQ_LOST = 0, 3, 4

# Loop gains, committed explicitly: kd 2, kp 2, ki 5, kf 1
GAINS = 0x01050202
# Reset values of the period and gain settings
RESET_PERIODS = 0x00020A0A
RESET_GAINS = Settings().gains
# Code lock thresholds of the tests that commit their settings: the reset -88 in pull-in, -128 in track
CN0_THR = 0xFFA8FF80
REQUANT_SHIFT = 4
IDLE = 400
GUARD = 16
# A strobe reads a context written at most this many samples before it, or this many after it
WINDOW_BEFORE = 2048
WINDOW_AFTER = 1024
SETTLE_TOLERANCE = 1 << 24
# Strobes closer than this could find the previous strobe's records still being formed
STROBE_SPACING = 1200
# A stop within this many beats after a period boundary finds that period's dump in the loop processor
STOP_IN_LOOP = 128

# Codes of the links: degree -> taps
CODES = {17: (3, 17), 18: (7, 18), 20: (3, 20)}


def code_of(degree, init=1):
    taps = sum(1 << (t - 1) for t in CODES[degree])
    return CodeConfig(taps, degree, init, (1 << degree) - 1)


def trk_reg(link, offset):
    return 0x600 + 0x20 * link + offset


def res_state(link):
    return 0x400 + 0x20 * link


def status_word(ctx, state):
    """TRK_STATUS of a link from its model context."""
    return ((state & 7) | ((ctx.code_lock & 1) << 4) | ((ctx.carrier_lock & 1) << 5) | ((ctx.coarse & 1) << 6)
            | ((ctx.skipped & 0xFF) << 8) | ((ctx.cn0 & 0xFFFF) << 16))


# Bits flipped in every expected record by +perturb=record_<field>, to show that the field is compared
RECORD_FIELDS = {"type": (0, 56), "link": (0, 53), "state": (0, 50), "overlap": (0, 49), "coarse": (0, 48),
                 "time": (0, 0), "chip": (1, 32), "frac": (1, 0), "cphase": (2, 32), "fcw": (2, 0), "rate": (3, 30),
                 "code_lock": (3, 17), "carrier_lock": (3, 16), "cn0": (3, 0)}


def parse_plusargs(words):
    args = {}
    for word in words:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            args[key] = value
    return args


class Strobe:
    def __init__(self, index, time, gap, settle, tag):
        self.index = index
        self.time = time
        self.gap = gap
        # Links whose record is checked against the injected signal
        self.settle = settle
        self.tag = tag


class Scenario:
    """Register script, beat stream, strobes and the tracker model run along them."""

    def __init__(self, name, seed, perturb=""):
        self.name = name
        # Deliberately wrong expectation, to show that a check fires
        self.perturb = perturb
        self.rng = np.random.default_rng(seed)
        self.commands = []
        self.tdata = []
        self.tuser = []
        self.tlast = []
        self.i8 = []
        self.q8 = []
        self.link = []
        self.active = []
        self.last = []
        self.times = []
        self.count = 0
        self.time = 0
        self.streamed = 0
        self.signals = {}
        self.strobes = []
        self.acq_expect = []
        self.truth_k = {}
        self.overlaps = 0
        self.epochs = [(0, Tracker())]
        self.events = []
        self.event_pos = 0
        self.model_pos = 0
        self.settings = [Settings() for _ in range(8)]
        self.final = False
        self.status_log = {}
        self.status_versions = {}
        # Links whose records with carrier lock must carry a word near the true one: link -> (word, limit)
        self.alias_links = {}

    @property
    def tracker(self):
        return self.epochs[-1][1]

    # Script

    def say(self, text):
        self.commands.append("M " + text)

    def write(self, addr, data):
        self.commands.append("W %03x %08x" % (addr, data & MASK32))

    def read(self, addr, expect, mask=MASK32, what=""):
        self.commands.append("R %03x %08x %08x %s" % (addr, expect & MASK32, mask & MASK32, what or "read"))

    def poll(self, addr, expect, mask, limit, what):
        self.commands.append("P %03x %08x %08x %x %s" % (addr, expect & MASK32, mask & MASK32, limit, what))

    def wait(self, cycles):
        self.commands.append("C %x" % cycles)

    def submit(self, result, what):
        if self.perturb == "job_result" and result != JOB_ACCEPTED:
            result ^= 1 << 4
        self.commands.append("U %08x %s" % (result, what))

    def wait_beat(self, index):
        """Hold the script until beat index of the background stream has been driven."""
        self.commands.append("A %x" % index)

    def mark(self, name):
        self.commands.append("Z %s" % name)

    def since(self, name, limit, what):
        """Check the cycles since a mark."""
        self.commands.append("Y %s %x %s" % (name, limit, what))

    def poll_beat(self, low, high, what):
        """Check the beat position at which the last poll matched."""
        self.commands.append("G %x %x %s" % (low, high, what))

    def stream(self, background=False):
        """Drive every beat appended so far; in the background the script goes on."""
        count = self.count - self.streamed
        if count > 0:
            self.commands.append("%s %x" % ("B" if background else "S", count))
        self.streamed = self.count

    def join(self):
        self.commands.append("J")

    def still_streaming(self, what):
        self.commands.append("K " + what)

    def records(self, count, limit):
        self.commands.append("Q %x %x" % (count, limit))

    # Settings

    def commit(self, link, periods=0x0A0A, gains=GAINS, aid=0, pll_thr=RESET_PLL_THR, cn0_thr=CN0_THR,
               lock_count=RESET_LOCK_COUNT, freq_thr=RESET_FREQ_THR):
        """Stage and commit the tracking settings of a link (between slots of that link)."""
        for offset, value in ((TRK_PERIODS, periods), (TRK_GAINS, gains), (TRK_AID, aid), (TRK_PLL_THR, pll_thr),
                              (TRK_CN0_THR, cn0_thr), (TRK_LOCK_COUNT, lock_count), (TRK_FREQ_THR, freq_thr)):
            self.write(trk_reg(link, offset), value)
        self.write(TRK_CMD, 1 | (link << 4))
        settings = Settings(periods, gains, aid, pll_thr, cn0_thr, lock_count, freq_thr)
        self.settings[link] = settings
        self.event("settings", (link, settings))

    def code_config(self, link, code):
        base = 0x100 + 0x10 * link
        self.write(base + 0, code.taps)
        self.write(base + 4, code.degree)
        self.write(base + 8, code.init)
        self.write(base + 12, code.length)

    # Beats

    def append(self, link, count, active, last, i8=None, q8=None):
        if i8 is None:
            i8 = np.zeros(count, dtype=np.int8)
            q8 = np.zeros(count, dtype=np.int8)
        flags = np.zeros(count, dtype=bool)
        if active and last:
            flags[-1] = True
        self.i8.append(np.asarray(i8, dtype=np.int8))
        self.q8.append(np.asarray(q8, dtype=np.int8))
        self.link.append(np.full(count, link, dtype=np.int64))
        self.active.append(np.full(count, active, dtype=bool))
        self.last.append(flags)
        self.times.append(np.arange(self.time, self.time + count, dtype=np.int64))
        start = self.count
        self.count += count
        self.time += count
        self._arrays = None
        return start

    def idle(self, count):
        return self.append(0, count, False, False)

    def slot(self, link, count, kind="signal", last=True, sigma=30.0):
        """A slot of a link carrying its signal, noise only, or nothing."""
        if kind == "signal":
            _, i8, q8 = generate(self.signals[link], count, self.time)
        elif kind == "noise":
            i8, q8 = noise_only(count, sigma, int(self.rng.integers(1 << 30)))
        else:
            i8 = q8 = None
        return self.append(link, count, True, last, i8, q8)

    def rotation(self, links, length, rounds, strobe_every=0, settle_after=None, kinds=None):
        """Slots of every link in turn, with idle guards, and a strobe every strobe_every slots."""
        number = 0
        for r in range(rounds):
            for link in links:
                kind = kinds(link, r) if kinds else "signal"
                self.slot(link, length, kind)
                self.idle(GUARD)
                number += 1
                if strobe_every and number % strobe_every == 0:
                    offset = int(self.rng.integers(0, GUARD))
                    settled = settle_after is not None and r >= settle_after
                    self.strobe_at(self.count - GUARD + offset, settle=list(links) if settled else (),
                                   tag="rotation")

    def arrays(self):
        if getattr(self, "_arrays", None) is None:
            self._arrays = {name: np.concatenate(getattr(self, name)) if getattr(self, name) else np.zeros(0)
                            for name in ("i8", "q8", "link", "active", "last", "times")}
        return self._arrays

    # Strobes

    def strobe_at(self, index, gap=0, settle=(), tag="", required=True):
        """A strobe in an idle cycle before beat index; gap > 0 adds a second one gap cycles later.

        A strobe within STROBE_SPACING beats of the previous one is left out, so that only the
        second strobe of a gap pair overlaps.
        """
        if index >= self.count:
            raise SystemExit("strobe at beat %d after the last beat" % index)
        if self.strobes and abs(index - self.strobes[-1].index) < STROBE_SPACING:
            if required:
                raise SystemExit("strobe %s at beat %d too close to the previous one" % (tag, index))
            self.skipped = getattr(self, "skipped", 0) + 1
            return None
        time = int(self.arrays()["times"][index])
        self.strobes.append(Strobe(index, time, gap, settle, tag))
        return time

    # Model

    def event(self, kind, payload, index=None):
        self.events.append((self.count if index is None else index, kind, payload))

    def _apply(self, kind, payload):
        tracker = self.tracker
        if kind == "stop_in_slot":
            return
        if kind == "settings":
            link, settings = payload
            tracker.set_settings(link, settings)
        elif kind == "handoff":
            link = payload["link"]
            before = len(tracker.versions[link])
            tracker.handoff(link, payload["code"], payload["log2n"], payload["log2k"], payload["chips"],
                            payload["frac"], payload["fcw"], payload["cap_time"], payload["qi"], payload["qq"],
                            log2p=payload.get("log2p", 0))
            # The pass runs after the search, so its writes lie between the capture end and the poll that
            # saw its end; a strobe after that poll reads them with no latency
            for version in tracker.versions[link][before:]:
                version.earliest = payload["earliest"]
                version.dump_time = payload["confirmed"] - WINDOW_BEFORE
        elif kind == "stop":
            link, time = payload
            before = len(tracker.versions[link])
            tracker.stop(link, time)
            # The stop is written while the stream waits, so every later strobe sees it
            if len(tracker.versions[link]) > before:
                tracker.versions[link][-1].dump_time = time - WINDOW_BEFORE
        elif kind == "reset":
            fresh = Tracker()
            fresh.settings = [Settings() for _ in range(8)]
            self.settings = [Settings() for _ in range(8)]
            self.epochs.append((payload, fresh))

    def _next_slot(self, position):
        data = self.arrays()
        active, links, lasts = data["active"], data["link"], data["last"]
        resets = [index for index, kind, _ in self.events if kind == "reset" and index > position]
        limit = min(resets) if resets else self.count
        while position < self.count and not active[position]:
            position += 1
        if position >= self.count:
            return None
        link = int(links[position])
        end = position + 1
        while end < limit and not lasts[end - 1] and active[end] and links[end] == link:
            end += 1
        closed = end < self.count or lasts[end - 1] or self.final or end == limit
        # The lane learns of an unmarked end only from a later beat before any reset
        ended = end < limit
        return position, end, link, closed, ended

    def model_to(self, index):
        """Run the model over every event and finished slot up to beat index."""
        data = self.arrays()
        while True:
            slot = self._next_slot(self.model_pos)
            event = self.events[self.event_pos] if self.event_pos < len(self.events) else None
            start = slot[0] if slot else self.count
            if event is not None and event[0] <= min(start, index):
                self._apply(event[1], event[2])
                self.event_pos += 1
                continue
            if slot is not None and slot[1] <= index and slot[3]:
                begin, end, link, _, ended = slot
                stop_at = self._stop_in_slot(link, begin, end)
                marked = bool(data["last"][end - 1])
                if stop_at is None:
                    self.tracker.live_slot(link, data["i8"][begin:end], data["q8"][begin:end],
                                           int(data["times"][begin]), marked=marked, ended=ended)
                else:
                    self.tracker.live_slot(link, data["i8"][begin:end], data["q8"][begin:end],
                                           int(data["times"][begin]), stop_at=stop_at, marked=marked,
                                           ended=ended)
                self.model_pos = end
                continue
            while event is not None and event[0] <= index:
                self._apply(event[1], event[2])
                self.event_pos += 1
                event = self.events[self.event_pos] if self.event_pos < len(self.events) else None
            return

    def _stop_in_slot(self, link, begin, end):
        """Dump of a slot during whose loop processing, or before whose end, a stop of its link arrives.

        A stop that comes a few beats after a period boundary finds the dump of the period that has
        just closed in the loop processor; a later stop comes before the dump of its own period.
        """
        settings = self.tracker.settings[link]
        for number in range(self.event_pos, len(self.events)):
            index, kind, payload = self.events[number]
            if kind == "stop" and payload[0] == link and begin <= index < end:
                log2t = settings.period_log2(self.tracker.state[link])
                offset = index - begin
                period, within = offset >> log2t, offset & ((1 << log2t) - 1)
                self.events[number] = (index, "stop_in_slot", payload)
                self.tracker.trace.append(("stop", link, index))
                return period - 1 if within < STOP_IN_LOOP and period > 0 else period
        return None

    def state(self, link):
        self.model_to(self.count)
        return self.tracker.state[link]

    def status_expect(self, link):
        """TRK_STATUS of a link in the model as it stands, with the mask of the bits it fixes."""
        self.model_to(self.count)
        state = self.tracker.state[link]
        ctx = self.tracker.ctx[link]
        if ctx is None or state == OFF:
            return OFF, 7
        return status_word(ctx, state), MASK32

    def expect_status(self, link, what, require=None):
        """Read TRK_STATUS against the model after every streamed slot; require is a state the
        specification asks for, checked with both lock bits."""
        value, mask = self.status_expect(link)
        state = self.tracker.state[link]
        ctx = self.tracker.ctx[link]
        if self.perturb == "status":
            value ^= 1
        if self.perturb == "skipped" and mask == MASK32:
            value ^= 1 << 8
        self.read(trk_reg(link, TRK_STATUS), value, mask, "%s: TRK_STATUS of link %d as the model, state %d, "
                  "skipped %d" % (what, link, state, getattr(ctx, "skipped", 0) if ctx else 0))
        if require is not None:
            self.read(trk_reg(link, TRK_STATUS), require | 0x30, 0x37, "%s: link %d in state %d with code and "
                      "carrier lock" % (what, link, require))
        return state

    # Status samples for the slot-count checks

    def sample_status(self, links, what):
        """Let the loops finish, then read TRK_STATUS of each link against the model and keep the
        reading for the slot-count checks of the testbench."""
        self.stream()
        self.wait(3000)
        self.model_to(self.count)
        for link in links:
            value, mask = self.status_expect(link)
            self.commands.append("T %d %08x %08x %s" % (link, value, mask, what))
            ctx = self.tracker.ctx[link]
            state = self.tracker.state[link]
            sample = (state, ctx.code_lock, ctx.carrier_lock) if ctx is not None else (OFF, 0, 0)
            self.status_log.setdefault(link, []).append(sample)
            self.status_versions.setdefault(link, []).append(len(self.tracker.versions[link]))

    def samples(self, link):
        return len(self.status_log.get(link, ()))

    def first_track(self, link, start, after_clear=False):
        """First sample from start in track with both locks; with after_clear, the first after one out of it."""
        log = self.status_log.get(link, [])
        cleared = not after_clear
        for number in range(start, len(log)):
            if log[number] != (TRACK, 1, 1):
                cleared = True
            elif cleared:
                return number
        return None

    def track_decided(self, link, start, bound, hold, after_clear=False):
        """The samples from start settle the track check: reached and held, or past its bound."""
        log = self.status_log.get(link, [])
        first = self.first_track(link, start, after_clear)
        if first is None:
            return len(log) - start >= bound
        if first - start + 1 > bound:
            return True
        return len(log) > first + hold or any(sample != (TRACK, 1, 1) for sample in log[first:])

    def state_changes(self, link, start):
        """State changes of every context write of the link since status sample start."""
        versions = self.tracker.versions[link][self.status_versions[link][start]:]
        states = [version.ctx.state for version in versions]
        return sum(1 for before, after in zip(states, states[1:]) if before != after)

    def gate_closures(self, link, start, end=None):
        """Gate closures of the live writes of the link between status samples start and end (the last)."""
        counts = self.status_versions[link]
        low = counts[start]
        high = counts[-1 if end is None else end]
        versions = self.tracker.versions[link][max(0, low - 1):high]
        return sum(1 for before, after in zip(versions, versions[1:])
                   if before.ctx.gate and not after.ctx.gate and after.source == "live")

    def check_track(self, link, start, bound, hold, what, after_clear=False):
        """Testbench check: track within bound slots from sample start, held with both locks for hold."""
        first = self.first_track(link, start, after_clear)
        log = self.status_log[link]
        held = 0
        if first is not None:
            for sample in log[first + 1:first + 1 + hold]:
                if sample != (TRACK, 1, 1):
                    break
                held += 1
        closures = self.gate_closures(link, start)
        self.say("model: %s, link %d in track after %s slots (limit %d), held %d of %d, %d gate closures and %d "
                 "state changes in %d slots" % (what, link, "no" if first is None else first - start + 1, bound,
                                                held, hold, closures, self.state_changes(link, start),
                                                len(log) - start))
        print("model: %s, link %d: slots to track %s, held %d of %d, gate closures %d, state changes %d" % (
            what, link, "none" if first is None else first - start + 1, held, hold, closures,
            self.state_changes(link, start)))
        self.commands.append("V %d %d %d %d %d %s" % (link, start, bound, hold, int(after_clear), what))
        self.commands.append("N %d %d %d %s" % (link, start, closures, what))

    def check_hold(self, link, start, what, closures_allowed=0, falls_allowed=0):
        """Testbench check from the first sample in track: gate closures and falls out of track, each within
        its limit, with the gate closures of the design equal to the model's."""
        first = self.first_track(link, start)
        log = self.status_log[link]
        if first is None:
            closures = falls = 0
        else:
            closures = self.gate_closures(link, first)
            falls = sum(1 for before, after in zip(log[first:], log[first + 1:])
                        if before == (TRACK, 1, 1) and after != (TRACK, 1, 1))
        lost = len([event for event in self.tracker.lost if event[0] == link])
        self.say("model: %s, link %d after reaching track: %d gate closures (%d allowed), %d falls out of track, "
                 "%d lock losses, over %d slots" % (what, link, closures, closures_allowed, falls, lost,
                                                    len(log) - first if first is not None else 0))
        print("model: %s, link %d: after track %d gate closures, %d falls out of track, %d lock losses" % (
            what, link, closures, falls, lost))
        self.commands.append("H %d %d %d %d %d %s" % (link, start, closures, closures_allowed, falls_allowed, what))

    def check_clear(self, link, start, bound, what):
        """Testbench check: carrier lock clear and the link out of track within bound slots."""
        log = self.status_log[link]
        clear = next((number for number in range(start, len(log)) if log[number][0] != TRACK or not log[number][2]),
                     None)
        self.say("model: %s, link %d carrier lock clear after %s slots (limit %d)" % (
            what, link, "no" if clear is None else clear - start + 1, bound))
        print("model: %s, link %d: slots to clear carrier lock %s" % (
            what, link, "none" if clear is None else clear - start + 1))
        self.commands.append("F %d %d %d %s" % (link, start, bound, what))
        return clear

    def stop(self, link, index=None):
        """Stop command for a link; with index, the stop is timed at that beat of the background stream."""
        self.write(TRK_CMD, 2 | (link << 4))
        self.event("stop", (link, int(self.arrays()["times"][index]) if index is not None else self.time),
                   index)

    # Acquisition and handoff

    def acquire(self, link, log2k=0, log2n=10, folds=4, nth=2, step_fcw=1 << 18, center=None, handoff=True,
                wait_pass=True, result=0x101, extra=0, background=False, hold=0, excise=None, log2p=0):
        """Queue a job for the link, stream an idle run and the slot it captures, and model the outcome.

        log2p is the job's fold factor (JOB_CTRL[26:25]); the capture holds 2*(P+1)*N*K samples.
        """
        sig = self.signals[link]
        code = sig.code
        n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
        capture = capture_length(n, k, p)
        cap_time = self.time + IDLE
        truth = sig.phase_at(cap_time)
        step = coverage(folds, nth, log2n, log2p)
        if center is None:
            center = int(round(sig.fcw * 2 ** 32))
        center &= MASK32
        job = {"link": link, "log2n": log2n, "folds": folds, "log2k": log2k, "nth": nth, "handoff": int(handoff),
               "step": step, "win_start": (int(np.floor(truth)) - n // 2 - 100) % code.length, "span": step,
               "ref_time": cap_time, "center_fcw": center, "step_fcw": step_fcw & MASK32, "bins": 1,
               "excl": n // 64, "peak_thr": 0, "conf_thr": 0, "budget": 0}
        if log2p:
            job["log2p"] = log2p
        if excise is not None:
            # Excision with threshold factor excise; the handoff pass then reads the cleaned capture
            job["excise"] = 1
            job["exc_thr"] = excise

        # Stimulus: idle run, then the slot the job captures
        self.idle(IDLE)
        begin = self.slot(link, capture + 64 + extra)
        self.idle(GUARD)
        data = self.arrays()
        qi, _ = requantize(data["i8"][begin:begin + capture], REQUANT_SHIFT)
        qq, _ = requantize(data["q8"][begin:begin + capture], REQUANT_SHIFT)
        di, dq = wipe_stream(qi, qq, center, n, k, p)
        job["conf_thr"] = correlate(di, dq, code, int(np.floor(truth)), 0, n, k, p) // 2
        if result == JOB_ACCEPTED and check_job(job, code) != 0:
            raise SystemExit("model: job of link %d refused with reason %d" % (link, check_job(job, code)))
        acq = Acquisition(job, code, qi, qq, cap_time)
        if excise is not None:
            # The confirmation threshold applies to the cleaned samples
            di, dq = wipe_stream(acq.qi, acq.qq, center, n, k, p)
            job["conf_thr"] = correlate(di, dq, code, int(np.floor(truth)), 0, n, k, p) // 2
            qi, qq = acq.qi, acq.qq
        outcome = acq.run()
        if outcome.get("state") != 3:
            raise SystemExit("model: acquisition of link %d not detected: %s" % (link, outcome))

        # Registers and submission
        self.code_config(link, code)
        self.write(REQUANT, REQUANT_SHIFT)
        self.write_job(job)
        self.submit(result, "job of link %d" % link)
        if hold:
            self.wait(hold)
        self.stream(background)
        self.acq_expect.append((link, 3, cap_time, outcome["fcw"], outcome["bin"] & 0xFF, outcome["ns"],
                                outcome["segment"] & 0xFF, outcome["chips"], outcome["frac"], outcome["metric"]))
        error = ((outcome["chips"] + outcome["frac"] / 256.0 - truth + code.length / 2) % code.length
                 - code.length / 2)
        residual = (int(round(sig.fcw * 2 ** 32)) - outcome["fcw"] + (1 << 31)) % (1 << 32) - (1 << 31)
        if getattr(self, "verbose", True):
            print("link %d: acquisition at %d, phase error %.2f/256 chip, bin %d, carrier residual %d "
                  "(step %d)" % (link, cap_time, error * 256, outcome["bin"], residual, step_fcw))
        handoff_info = {"link": link, "code": code, "log2n": log2n, "log2k": log2k, "chips": outcome["chips"],
                        "frac": outcome["frac"], "fcw": outcome["fcw"], "cap_time": cap_time, "qi": qi, "qq": qq,
                        "earliest": cap_time + capture, "log2p": log2p}
        if handoff and wait_pass:
            self.finish_handoff(handoff_info)
        return handoff_info, outcome

    def finish_handoff(self, info):
        """Wait for the detection and the end of the pass, and model the pass there."""
        link = info["link"]
        self.poll(res_state(link), 3, 7, 600000, "link %d detected" % link)
        info["confirmed"] = self.time
        self.event("handoff", info)
        state = self.state(link)
        self.poll(trk_reg(link, TRK_STATUS), state, 7, 200000, "link %d handoff pass ends in state %d" % (
            link, state))
        self.read(TRK_TRACKED, 1 << link, 1 << link, "TRK_TRACKED link %d" % link)
        return state

    def abort(self, link):
        """Abort the armed job of a link; its record has state 5 and no capture time."""
        self.write(0x234, 2 | (link << 4))
        self.poll(res_state(link), 5, 7, 4000, "job of link %d aborted" % link)
        self.acq_expect.append((link, 5, 0, 0, 0, 0, 0, 0, 0, 0))

    def reset(self, cycles, addr, expect, mask, what):
        """Reset alone with the stream stopped, then a read in the first cycle after it."""
        self.stream()
        self.commands.append("X %x %03x %08x %08x %s" % (cycles, addr, expect & MASK32, mask & MASK32, what))
        self.event("reset", self.count)
        self.time = 0

    def reset_write_read(self, cycles, waddr, wdata, raddr, what):
        """Reset alone with the stream stopped, then a write and a read accepted in the first cycle after it."""
        self.stream()
        self.commands.append("D %x %03x %08x %03x %s" % (cycles, waddr, wdata & MASK32, raddr, what))
        self.event("reset", self.count)
        self.time = 0

    def registers(self, what):
        """Read every register and compare it with the testbench's register model."""
        self.commands.append("O " + what)

    def write_job(self, job):
        self.write(JOB_CTRL, job["link"] | (job["log2n"] << 4) | (job["folds"] << 8) | (job["log2k"] << 16)
                   | (job["nth"] << 20) | (job["handoff"] << 24) | (job.get("log2p", 0) << 25))
        for addr, key in ((0x204, "step"), (0x208, "win_start"), (0x20C, "span")):
            self.write(addr, job[key])
        self.write(0x210, job["ref_time"] & MASK32)
        self.write(0x214, job["ref_time"] >> 32)
        for addr, key in ((0x218, "center_fcw"), (0x21C, "step_fcw"), (0x220, "bins"), (0x224, "excl"),
                          (0x228, "peak_thr"), (0x22C, "conf_thr"), (0x230, "budget")):
            self.write(addr, job[key])
        if "excise" in job:
            self.write(0x23C, job["excise"] | (job["exc_thr"] << 8))

    # Output

    def finish(self, out):
        self.final = True
        self.model_to(self.count + 1)
        os.makedirs(out, exist_ok=True)
        data = self.arrays()
        with open(os.path.join(out, "stream.hex"), "w") as handle:
            for i, q, link, active, last in zip(data["i8"], data["q8"], data["link"], data["active"], data["last"]):
                handle.write("%04x %x %x\n" % (((int(q) & 0xFF) << 8) | (int(i) & 0xFF),
                                               (int(active) << 3) | int(link), int(last)))
        with open(os.path.join(out, "strobes.txt"), "w") as handle:
            for strobe in self.strobes:
                handle.write("%x %x\n" % (strobe.index, strobe.gap))
        with open(os.path.join(out, "script.txt"), "w") as handle:
            # Let the last records drain before the check
            handle.write("\n".join(self.commands + ["C 7d0", "E"]) + "\n")
        self.write_dumps(os.path.join(out, "dumps.txt"))
        with open(os.path.join(out, "expected.txt"), "w") as handle:
            for fields in self.acq_expect:
                handle.write("acq %d %d %x %x %x %d %x %x %x %x\n" % fields)
            lines, summary = self.expected_records()
            handle.write("".join(lines))
            handle.write("overlaps %d\n" % self.overlaps)
        print("%s: %d beats, %d strobes (%d left out for spacing), %d commands, %d records expected, "
              "%d optional, %d checked against the injected signal" % (
                  self.name, self.count, len(self.strobes), getattr(self, "skipped", 0), len(self.commands),
                  summary[0], summary[1], self.truth_count))
        for k, errors in sorted(self.truth_k.items()):
            if errors:
                print("model ranging K %d: worst %.3f/256 chip over %d records, carrier word %d, code rate %d, "
                      "%d values outside the limits" % (k, max(errors), len(errors), self.worst_fcw, self.worst_rate,
                                                        self.model_misses))

    def write_dumps(self, path):
        """Every dump of the model with its terms and the context it wrote, for stage-by-stage comparison."""
        with open(path, "w") as handle:
            for epoch, (_, tracker) in enumerate(self.epochs):
                for dump in tracker.dumps:
                    terms = dump.get("terms") or {}
                    handle.write("epoch %d link %d %s time %d count %d t %d full %d means %s a %s mp %s phi %s "
                                 "dphi %s q %s dll %s written %d state %d\n" % (
                                     epoch, dump["link"], dump["lane"], dump["time"], dump["count"], dump["log2t"],
                                     dump["full"], ",".join(str(m) for m in dump.get("means", ())),
                                     terms.get("a"), terms.get("mp"), terms.get("phi"), terms.get("dphi"),
                                     terms.get("q"), terms.get("dll"), dump["written"], dump["state_after"]))
                for link in range(8):
                    for version in tracker.versions[link]:
                        handle.write("epoch %d link %d version %d %s time %d %r\n" % (
                            epoch, link, version.order, version.source, version.ctx.time, version.ctx))

    def epoch_of(self, index):
        tracker = self.epochs[0][1]
        for start, candidate in self.epochs:
            if index >= start:
                tracker = candidate
        return tracker

    def expected_records(self):
        """Acceptable measurement records of every strobe and link."""
        lines = []
        required = optional = 0
        pending_overlap = False
        for number, strobe in enumerate(self.strobes):
            tracker = self.epoch_of(strobe.index)
            # A second strobe a few cycles later finds the records still being formed
            overlap_free = pending_overlap or strobe.gap > 0
            first = True
            for link in range(8):
                base, later = tracker.candidates(link, strobe.time, WINDOW_BEFORE, WINDOW_AFTER)
                versions = ([base] if base is not None else []) + later
                alternatives = []
                absent = base is None or base.ctx.state not in (PULL, TRACK)
                for version in versions:
                    if version.ctx.state in (PULL, TRACK):
                        beats = measurement(version.ctx, link, strobe.time, False)
                        if beats not in alternatives:
                            alternatives.append(beats)
                    else:
                        absent = True
                if not alternatives:
                    continue
                free = overlap_free and (strobe.gap > 0 or first)
                mode = int(absent) | (2 if free else 0)
                lines.append("meas %x %d %d %d\n" % (strobe.time, link, mode, len(alternatives)))
                for beats in alternatives:
                    beats = list(beats)
                    if self.perturb.startswith("record_"):
                        beat, bit = RECORD_FIELDS[self.perturb[7:]]
                        beats[beat] ^= 1 << bit
                    lines.append("%016x %016x %016x %016x\n" % tuple(beats))
                if absent:
                    optional += 1
                else:
                    required += 1
                    if first and pending_overlap:
                        pending_overlap = False
                first = False
                if link in self.alias_links:
                    word, tolerance = self.alias_links[link]
                    lines.append("alias %x %d %x %x\n" % (strobe.time, link, word & MASK32, tolerance))
                sig = self.signals.get(link)
                # A link that the model loses after it settled has no truth to meet; its loss fails the test
                lost = any(event[0] == link for event in tracker.lost)
                if link in strobe.settle and sig is not None and not (absent and lost):
                    lines.append(self.truth_line(strobe.time, link, sig, versions))
                    self.truth_count += 1
                    if absent:
                        raise SystemExit("model: record of settled link %d at %d may be absent" % (link, strobe.time))
            if strobe.gap > 0:
                self.overlaps += 1
                pending_overlap = True
        return lines, (required, optional)

    def truth_line(self, time, link, sig, versions):
        """Injected code phase, carrier word and code rate at a strobe, with the model's own error."""
        length = sig.code.length
        phase = sig.phase_at(time)
        whole = int(np.floor(phase))
        fixed = (whole % length) * 2 ** 32 + int(round((phase - whole) * 2 ** 32))
        k = sig.k
        fcw = int(round(sig.fcw * 2 ** 32)) & MASK32
        rate = int(round(sig.chip_rate() * 2 ** 32))
        for version in versions:
            if version.ctx.state not in (PULL, TRACK):
                continue
            m = propagate(version.ctx, time)
            estimate = m.chip * 2 ** 32 + m.frac
            error = (estimate - fixed + length * 2 ** 31) % (length * 2 ** 32) - length * 2 ** 31
            self.truth_k.setdefault(k, []).append(abs(error) / 2.0 ** 24)
            fcw_error = abs((m.pll_int - fcw + 2 ** 31) % 2 ** 32 - 2 ** 31)
            self.model_misses += (abs(error) > self.phase_tolerance) + (fcw_error > self.fcw_tolerance) + (
                abs(m.rate0 - rate) > self.rate_tolerance)
            self.worst_fcw = max(self.worst_fcw, fcw_error)
            self.worst_rate = max(self.worst_rate, abs(m.rate0 - rate))
        tolerance = 0 if self.perturb == "truth" else self.phase_tolerance
        state = self.settle_state
        if self.perturb == "settled_state" and state >= 0:
            state = PULL
        return "truth %x %d %x %x %x %x %x %x %x %d %d\n" % (
            time, link, fixed, length, tolerance, fcw, self.fcw_tolerance, rate, self.rate_tolerance, k, state)

    model_misses = 0
    truth_count = 0
    # State that a settled record must show with both locks, or -1
    settle_state = -1
    worst_fcw = 0
    worst_rate = 0
    phase_tolerance = SETTLE_TOLERANCE
    fcw_tolerance = 1 << 18
    rate_tolerance = 1 << 14


# Tests

def track_links(sc, links, log2k=0, **kw):
    """Acquire and hand off every link in turn, each while no other slot streams."""
    for link in links:
        sc.acquire(link, log2k=log2k, **kw)


def test_handoff_track(sc, args):
    sc.say("acquisition, handoff and live tracking of link 2")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[2] = TrackSignal(code_of(17), 1, code_phase=31234.4, fcw=0.00031, amplitude=64.0, carrier_phase=1.1)
    sc.commit(2)
    sc.acquire(2)
    # Coarse state before the first live slot
    sc.idle(3000)
    sc.strobe_at(sc.count - 2800, tag="coarse")
    sc.strobe_at(sc.count - 1400, tag="coarse")
    sc.stream()
    sc.records(3, 20000)
    sc.say("live slots with strobes")
    for r in range(24):
        sc.slot(2, 3000 + 37 * r)
        sc.idle(GUARD + r)
        sc.strobe_at(sc.count - 1500 - 13 * r, tag="mid slot")
        sc.strobe_at(sc.count - 2, tag="slot end")
    sc.stream()
    sc.wait(3000)
    final = sc.state(2)
    sc.read(trk_reg(2, TRK_STATUS), final, 7, "TRK_STATUS state of link 2")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(IRQ_STATUS, 1 << IRQ_DETECTED, 0x1FF, "IRQ_STATUS detected only")


def test_exc_handoff(sc, args):
    sc.say("acquisition with excision, handoff from the cleaned capture and live tracking of link 2")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[2] = TrackSignal(code_of(17), 1, code_phase=31234.4, fcw=0.00031, amplitude=64.0, carrier_phase=1.1)
    sc.commit(2)
    sc.acquire(2, excise=0x60)
    sc.idle(3000)
    sc.strobe_at(sc.count - 2800, tag="coarse")
    sc.strobe_at(sc.count - 1400, tag="coarse")
    sc.stream()
    sc.records(3, 20000)
    for r in range(8):
        sc.slot(2, 3000 + 37 * r)
        sc.idle(GUARD + r)
        sc.strobe_at(sc.count - 1500 - 13 * r, tag="mid slot")
    sc.stream()
    sc.wait(3000)
    final = sc.state(2)
    sc.read(trk_reg(2, TRK_STATUS), final, 7, "TRK_STATUS state of link 2")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")


def test_handoff_fold(sc, args):
    log2p = int(args.get("log2p", "2"))
    log2k = int(args.get("log2k", "0"))
    log2n = int(args.get("log2n", "10"))
    p, k, n = 1 << log2p, 1 << log2k, 1 << log2n
    folds = int(args.get("folds", str(2 * p + 1)))
    link = int(args.get("link", "3"))
    max_slots = int(args.get("slots", "20"))
    code = code_of(18, 5)
    capture = capture_length(n, k, p)
    sc.say("acquisition at P %d, K %d, N %d, F %d, Nth 2, handoff over the %d samples of the capture and live "
           "tracking of link %d" % (p, k, n, folds, capture, link))
    sc.write(IRQ_ENABLE, 0x1FF)

    # Place the signal away from half a chip, where 8-bit samples cannot range to 1/256 chip
    phase = float(sc.rng.integers(2000, code.length - 2000)) + float(sc.rng.uniform(0.05, 0.4))
    sc.signals[link] = TrackSignal(code, k, code_phase=phase, fcw=0.00031, amplitude=96.0,
                                   carrier_phase=float(sc.rng.uniform(0, 6.28)))
    sc.commit(link)

    # Detect with the Doppler step 1/(2*P*N*K) and hand off over the whole capture
    sc.acquire(link, log2k=log2k, log2n=log2n, folds=folds, nth=2, log2p=log2p,
               step_fcw=1 << (31 - log2n - log2k - log2p))
    passes = [dump for dump in sc.tracker.dumps if dump["lane"] == "handoff" and dump["link"] == link]
    samples = sum(dump["count"] for dump in passes)
    print("model: handoff pass of %d samples in %d dumps of %d, ends in state %d" % (
        samples, len(passes), 1 << passes[0]["log2t"], sc.tracker.state[link]))
    if samples != capture or sc.tracker.state[link] != PULL:
        raise SystemExit("model: the pass over the capture does not leave link %d in pull-in" % link)

    # Coarse state before the first live slot
    sc.idle(3000)
    sc.strobe_at(sc.count - 2800, tag="coarse")
    sc.strobe_at(sc.count - 1400, tag="coarse")
    sc.stream()
    sc.records(3, 20000)

    # Live slots until the model has held track for six slots
    sc.say("live slots with strobes")
    tracked = 0
    for r in range(max_slots):
        settled = [link] if tracked >= 2 else []
        sc.slot(link, 3000 + 37 * r)
        sc.idle(GUARD + r)
        sc.strobe_at(sc.count - 1500 - 13 * r, settle=settled, tag="mid slot")
        sc.strobe_at(sc.count - 2, settle=settled, tag="slot end")
        sc.model_to(sc.count)
        tracked = tracked + 1 if sc.tracker.state[link] == TRACK else 0
        if tracked >= 6:
            break
    print("model: link %d %s after %d live slots" % (link, "in track" if tracked else "not in track", r + 1))
    if tracked < 6:
        raise SystemExit("model: link %d not held in track within %d live slots" % (link, max_slots))
    sc.stream()
    sc.wait(3000)
    sc.expect_status(link, "after the live slots", require=TRACK)
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(IRQ_STATUS, 1 << IRQ_DETECTED, 0x1FF, "IRQ_STATUS detected only")


def test_fold_handoff_track(sc, args):
    log2p = int(args.get("log2p", "2"))
    sc.say("acquisition at P = %d, handoff from the folded capture and live tracking of link 2" % (1 << log2p))
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[2] = TrackSignal(code_of(17), 1, code_phase=41234.4, fcw=0.00021, amplitude=64.0, carrier_phase=0.4)
    sc.commit(2)
    sc.acquire(2, folds=10, log2p=log2p)
    sc.idle(3000)
    sc.strobe_at(sc.count - 2800, tag="coarse")
    sc.strobe_at(sc.count - 1400, tag="coarse")
    sc.stream()
    sc.records(3, 20000)
    sc.say("live slots with strobes")
    for r in range(24):
        sc.slot(2, 3000 + 37 * r)
        sc.idle(GUARD + r)
        sc.strobe_at(sc.count - 1500 - 13 * r, tag="mid slot")
    sc.stream()
    sc.wait(3000)
    final = sc.state(2)
    if final != 3:
        raise SystemExit("model: link 2 ends in state %d, not in track, after a handoff at P = %d" % (
            final, 1 << log2p))
    sc.read(trk_reg(2, TRK_STATUS), 3, 7, "TRK_STATUS of link 2 in track")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")


def test_ranging(sc, args):
    log2k = int(args.get("log2k", "0"))
    amplitude = float(args.get("amplitude", "64"))
    k = 1 << log2k
    fractions = [0.0, 1 / 256, 37 / 256, 0.25, 127 / 256, 0.5, 193 / 256, 255 / 256]
    if "delays" in args:
        fractions = [int(word) / 256.0 for word in args["delays"].split(",")]
    reset = args.get("settings") == "reset"
    slot = int(args.get("slot", "4500"))
    rounds = int(args.get("rounds", "10"))
    settle = int(args.get("settle", "5"))
    sc.say("noise-free ranging at K %d, %d LSB, %d links at fractional delays %s/256" % (
        k, amplitude, len(fractions), ",".join(str(round(f * 256)) for f in fractions)))
    sc.write(IRQ_ENABLE, 0x1FF)
    for link, fraction in enumerate(fractions):
        sc.signals[link] = TrackSignal(code_of(17), k, code_phase=11000 + 7919 * link + fraction,
                                       fcw=1.0 / 8192, amplitude=amplitude, carrier_phase=0.3 + link)
    # Each link is tracked alone in its turn; the others stay tracked without slots
    for link in range(len(fractions)):
        sc.say("link %d, delay fraction %d/256" % (link, round(fractions[link] * 256)))
        if reset:
            sc.commit(link, periods=RESET_PERIODS, gains=RESET_GAINS)
        else:
            sc.commit(link)
        sc.acquire(link, log2k=log2k)
        sc.rotation([link], slot, rounds, strobe_every=1, settle_after=settle)
        sc.stream()
    sc.wait(3000)
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(TRK_TRACKED, (1 << len(fractions)) - 1, 0xFF, "every link tracked")


def test_doppler(sc, args):
    ratio = 2.0 ** -9
    aid = int(round(ratio * 2 ** 32))
    sc.say("code and carrier Doppler with the carrier-aided DLL, TRK_AID %d" % aid)
    sc.write(IRQ_ENABLE, 0x1FF)
    dopplers = {1: 0.0123, 3: -0.0201}
    for link, fcw in dopplers.items():
        sc.signals[link] = TrackSignal(code_of(17), 1, code_phase=5000.25 + 20011 * link, fcw=fcw,
                                       aid_ratio=ratio, amplitude=64.0, carrier_phase=2.0 * link)
        sc.commit(link, aid=aid)
    track_links(sc, dopplers)
    # Code Doppler sweeps the delay through whole chips, where K = 1 ranging is weakest
    sc.phase_tolerance = 2 << 24
    sc.fcw_tolerance = 1 << 19
    sc.rotation(list(dopplers), 5000, 14, strobe_every=2, settle_after=7)
    sc.stream()
    sc.wait(3000)
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")


def test_handoff_live(sc, args):
    sc.say("handoff of link 5 while link 1 is tracked and its slots stream")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[1] = TrackSignal(code_of(17), 1, code_phase=777.7, fcw=0.0002, amplitude=64.0)
    sc.signals[5] = TrackSignal(code_of(18, 5), 1, code_phase=4321.1, fcw=-0.0004, amplitude=64.0, carrier_phase=2.5)
    sc.commit(1)
    sc.commit(5)
    sc.acquire(1)
    sc.rotation([1], 3500, 3, strobe_every=1)
    sc.stream()
    # Search and handoff of link 5 with link 1 live
    info, _ = sc.acquire(5, wait_pass=False, background=True)
    sc.join()
    sc.rotation([1], 3500, 30, strobe_every=2)
    sc.stream(background=True)
    sc.poll(res_state(5), 3, 7, 600000, "link 5 detected")
    info["confirmed"] = sc.time
    sc.event("handoff", info)
    state = sc.state(5)
    sc.poll(trk_reg(5, TRK_STATUS), state, 7, 200000, "link 5 handoff pass ends in state %d" % state)
    sc.still_streaming("link 1 slots still streaming when the pass has ended")
    sc.join()
    sc.say("both links live")
    sc.rotation([1, 5], 3500, 10, strobe_every=2)
    sc.stream()
    sc.wait(3000)
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS, no sample of link 1 lost")
    sc.read(TRK_TRACKED, 0x22, 0xFF, "links 1 and 5 tracked")


def test_slot_switch(sc, args):
    sc.say("back-to-back slots, short dumps, strobes at slot switches and around dumps, strobe overlap")
    sc.write(IRQ_ENABLE, 0x1FF)
    for link in (0, 3, 6):
        sc.signals[link] = TrackSignal(code_of(17), 1, code_phase=1000.5 + 30000 * link, fcw=0.0001 * (link - 3),
                                       amplitude=64.0, carrier_phase=link)
        sc.commit(link)
    track_links(sc, (0, 3, 6))
    sc.say("back-to-back slots of different links without guards")
    order = [0, 3, 6, 3, 0, 6, 6, 0, 3]
    for r in range(6):
        for number, link in enumerate(order):
            length = 1024 * (1 + number % 3) + (0 if number % 2 else 333 + r)
            start = sc.slot(link, length, last=(number % 4 != 1))
            # Strobes in the cycles around the slot switch or around the first dump of the slot
            if number % 2 == 0:
                sc.strobe_at(start + (number % 5) - 2, tag="switch", required=False)
            elif length > 1026:
                sc.strobe_at(start + 1024 + (number % 3) - 1, tag="dump", required=False)
        if r == 3:
            # Two strobes in quick succession
            if sc.strobe_at(sc.count - 700, gap=3, tag="overlap", required=False) is None:
                raise SystemExit("overlapping strobe pair left out")
    # A slot that ends at an idle beat, without a last mark
    sc.slot(3, 2500, last=False)
    sc.idle(2000)
    sc.strobe_at(sc.count - 1000, tag="after unmarked end")
    sc.slot(3, 2100)
    sc.idle(2000)
    sc.strobe_at(sc.count - 1000, tag="after slot")
    sc.stream()
    sc.wait(3000)
    sc.read(TRK_OVERLAPS, 1, MASK32, "TRK_OVERLAPS")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")


def test_lock_loss(sc, args):
    sc.say("carrier frequency jump (FLL fallback), then noise (lock lost)")
    sc.write(IRQ_ENABLE, 0x1FF)
    base = 0.0002
    sc.signals[4] = TrackSignal(code_of(17), 1, code_phase=9999.9, fcw=base, amplitude=64.0)
    sc.commit(4)
    sc.acquire(4)
    # Slots until the model has the link in track, then two more
    for number in range(40):
        sc.rotation([4], 5000, 1, strobe_every=1)
        if sc.state(4) == TRACK:
            sc.rotation([4], 5000, 2, strobe_every=1)
            print("model: link 4 in track after %d slots" % (number + 1))
            break
    sc.stream()
    state = sc.state(4)
    sc.read(trk_reg(4, TRK_STATUS), TRACK, 7, "link 4 in track before the jump")
    if state != TRACK:
        raise SystemExit("model: link 4 not in track before the jump (state %d)" % state)
    # A frequency step keeps the signal but breaks the carrier loop
    jump = TrackSignal(code_of(17), 1, code_phase=9999.9, fcw=base + 0.00006, amplitude=64.0)
    jump.carrier_phase = 2 * np.pi * (base - jump.fcw) * sc.time
    sc.signals[4] = jump
    seen_pull = None
    for r in range(12):
        sc.slot(4, 5000)
        sc.idle(GUARD)
        sc.strobe_at(sc.count - 8, tag="jump")
        if seen_pull is None and sc.state(4) == PULL:
            seen_pull = r
    if seen_pull is None:
        raise SystemExit("model: no fallback to pull-in after the jump")
    print("model: fallback to pull-in within %d slots of the jump" % (seen_pull + 1))
    sc.stream()
    reset = Settings()
    sc.say("signal replaced by noise, with the reset code lock thresholds of %d in pull-in and %d in track" % (
        reset.cn0_pull, reset.cn0_thr))
    sc.commit(4, cn0_thr=reset.cn0_word)
    allowed = sc.settings[4].lock_count
    sc.write(IRQ_STATUS, 0x1FF)
    removal = sc.count
    removal_time = int(sc.arrays()["times"][removal]) if removal < sc.count else sc.time
    for r in range(10):
        sc.slot(4, 5000, kind="noise")
        sc.idle(GUARD)
        sc.strobe_at(sc.count - 8, tag="noise")
    sc.model_to(sc.count)
    times = sc.arrays()["times"]
    full = [dump["time"] for dump in sc.tracker.dumps
            if dump["link"] == 4 and dump["lane"] == "live" and dump["full"] and dump["time"] > removal_time]
    lost = [time for link, time in sc.tracker.lost if link == 4 and time > removal_time]
    # Keep the expected reads of a lost link, so that a model that holds lock makes the test fail in simulation
    if lost:
        dumps = sum(1 for time in full if time <= lost[0])
        sc.say("model: code lock lost at full noise dump %d, %d allowed" % (dumps, allowed))
        print("model: code lock lost at full noise dump %d, %d allowed" % (dumps, allowed))
    else:
        print("model: lock not lost on noise (state %d); the checks below still expect it lost" % sc.state(4))
    bound = int(np.searchsorted(times, full[allowed - 1])) if len(full) >= allowed else sc.count
    if sc.perturb == "loss_dumps":
        bound = int(np.searchsorted(times, full[allowed - 2]))
    sc.stream(background=True)
    sc.poll(IRQ_STATUS, 1 << IRQ_LOST, 1 << IRQ_LOST, 20 * 5000 + 20000, "interrupt 4 lock lost")
    sc.poll_beat(removal, bound + 400, "lock lost within %d full dumps of noise" % allowed)
    sc.join()
    sc.wait(2000)
    sc.read(trk_reg(4, TRK_STATUS), LOST, 7, "TRK_STATUS state lost")
    sc.read(IRQ_STATUS, 1 << IRQ_LOST, 1 << IRQ_LOST, "interrupt 4 lock lost")
    sc.read(TRK_TRACKED, 0, 1 << 4, "link 4 no longer tracked")
    sc.commands.append("I 1 irq high with lock lost enabled")


def test_data_flip(sc, args):
    sc.say("data transitions inside integration periods")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[6] = TrackSignal(code_of(17), 1, code_phase=64000.3, fcw=-0.0001, amplitude=64.0)
    sc.commit(6)
    sc.acquire(6)
    sc.rotation([6], 4000, 5, strobe_every=1)
    flips = []
    for r in range(14):
        start = sc.time
        # One transition a third of the way into the second period of the slot
        flips.append(start + 1024 + 341 + 7 * r)
        sc.signals[6].data_flips = tuple(flips)
        sc.slot(6, 4000)
        sc.idle(GUARD)
        sc.strobe_at(sc.count - 4, tag="flip")
    sc.stream()
    sc.wait(2000)
    sc.read(trk_reg(6, TRK_STATUS), TRACK, 7, "link 6 stays in track")
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")
    if sc.state(6) != TRACK:
        raise SystemExit("model: data transitions broke the lock")


def half_step_signal(sc, link, sign, step, center, code_phase):
    """A signal near a bin midpoint whose refined bin leaves half a step of residual of the wanted sign."""
    best = None
    for offset in (step / 2.0, -step / 2.0):
        for nudge in (0, 8, -8, 64, -64, 512, -512):
            fcw = (center + offset + nudge) / 2 ** 32
            trial = Scenario("trial", 1)
            trial.verbose = False
            trial.signals = {link: TrackSignal(code_of(17), 1, code_phase=code_phase, amplitude=64.0, fcw=fcw,
                                               carrier_phase=link)}
            trial.time = sc.time
            _, outcome = trial.acquire(link, step_fcw=step, center=center)
            residual = (center + offset + nudge - outcome["fcw"] + 2 ** 31) % 2 ** 32 - 2 ** 31
            score = abs(abs(residual) - step / 2.0)
            if residual * sign > 0 and (best is None or score < best[0]):
                best = (score, trial.signals[link], residual)
    if best is None or best[0] > step / 16:
        raise SystemExit("model: no residual of sign %d near half a step" % sign)
    print("link %d: carrier residual %d after refinement" % (link, best[2]))
    return best[1]


def test_pullin_limit(sc, args):
    sc.say("handoff at plus and minus half a Doppler step at the longest legal pull-in period, and reason 15")
    sc.write(IRQ_ENABLE, 0x1FF)
    # The step that the limit allows at t_pull 12: step * 2^12 = 2^29
    step = 1 << 17
    center = 0x00100000
    for link, sign in ((2, 1), (7, -1)):
        # Code lock after 2 dumps, carrier lock after one agreeing block, and the gate from block 2
        sc.commit(link, periods=0x0C0A, gains=0x02050202, lock_count=LONG_LOCK_COUNT, freq_thr=LONG_FREQ_THR)
        sc.signals[link] = half_step_signal(sc, link, sign, step, center, 3000.6 + 40000 * link)
        sc.acquire(link, step_fcw=step, center=center)
        sc.say("link %d pulls in on 4,096-sample periods" % link)
        start = sc.slot(link, 400000)
        sc.idle(GUARD)
        for n in range(8):
            sc.strobe_at(start + 25000 + 50000 * n, tag="pull-in")
        sc.stream()
        # Let the loop processor write the slot's last dump before the status is read
        sc.wait(3000)
        state = sc.state(link)
        print("model: link %d in state %d after 400,000 samples of pull-in" % (link, state))
        sc.expect_status(link, "after pull-in", require=TRACK)
    sc.say("a handoff job whose step breaks the pull-in limit of the pass, 2^21 at N 1,024 and K 1")
    sc.signals[0] = TrackSignal(code_of(17), 1, code_phase=100.0, amplitude=64.0)
    sc.commit(0, periods=0x0C0A)
    limit = acquisition_step(10, 0)
    job = {"link": 0, "log2n": 10, "folds": 4, "log2k": 0, "nth": 2, "handoff": 1, "step": 2048, "win_start": 0,
           "span": 2048, "ref_time": 0, "center_fcw": 0, "step_fcw": limit + 1, "bins": 1, "excl": 16,
           "peak_thr": 0, "conf_thr": 1000, "budget": 0}
    sc.write(IRQ_STATUS, 0x1FF)
    sc.write_job(job)
    sc.submit(0x102 | (15 << 4), "step above the limit, reason 15")
    sc.read(IRQ_STATUS, 1 << IRQ_REJECTED, 1 << IRQ_REJECTED, "interrupt 3 rejected")
    job["step_fcw"] = limit
    sc.write_job(job)
    sc.submit(0x101, "step at the limit accepted")
    sc.abort(0)
    # The committed pull-in period no longer limits the step
    job["step_fcw"] = step + 1
    sc.write_job(job)
    sc.submit(0x101, "step above 1/8 cycle per pull-in period of 4,096 samples accepted")
    sc.abort(0)


def test_job_during_handoff(sc, args):
    sc.say("jobs for a link while its job is queued, active and handing off")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[3] = TrackSignal(code_of(17), 1, code_phase=23456.2, fcw=0.0001, amplitude=64.0)
    sc.commit(3)
    info, _ = sc.acquire(3, wait_pass=False)
    # The job is queued or active: reason 9 (the shadow registers still hold it)
    sc.submit(0x102 | (9 << 4), "second job while queued or active, reason 9")
    sc.stream()
    sc.poll(trk_reg(3, TRK_STATUS), HANDOFF, 7, 600000, "link 3 in handoff")
    sc.submit(0x102 | (14 << 4), "job during the handoff pass, reason 14")
    sc.read(IRQ_STATUS, 1 << IRQ_REJECTED, 1 << IRQ_REJECTED, "interrupt 3")
    info["confirmed"] = sc.time
    sc.event("handoff", info)
    state = sc.state(3)
    sc.poll(trk_reg(3, TRK_STATUS), state, 7, 200000, "link 3 handoff pass ends in state %d" % state)
    sc.rotation([3], 3000, 4, strobe_every=1)
    sc.stream()


def test_tracked_reject(sc, args):
    sc.say("a job for a tracked link, then stop and the same job")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[1] = TrackSignal(code_of(17), 1, code_phase=42.42, fcw=0.0, amplitude=64.0)
    sc.commit(1)
    info, _ = sc.acquire(1)
    sc.rotation([1], 3000, 4, strobe_every=1)
    sc.stream()
    sc.write(IRQ_STATUS, 0x1FF)
    sc.submit(0x102 | (14 << 4), "job for a tracked link, reason 14")
    sc.read(IRQ_STATUS, 1 << IRQ_REJECTED, 1 << IRQ_REJECTED, "interrupt 3")
    sc.write(TRK_CMD, 2 | (1 << 4))
    sc.event("stop", (1, sc.time))
    sc.read(trk_reg(1, TRK_STATUS), OFF, 7, "TRK_STATUS off after stop")
    sc.read(TRK_TRACKED, 0, 2, "TRK_TRACKED clear after stop")
    # Strobes after the stop give no record of link 1
    sc.idle(2000)
    sc.strobe_at(sc.count - 700, tag="stopped")
    sc.stream()
    sc.submit(0x101, "same job after stop, accepted")
    sc.abort(1)


def test_reset_mid_track(sc, args):
    sc.say("reset during live tracking, access in the first cycle after it, then a new handoff")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[0] = TrackSignal(code_of(17), 1, code_phase=555.5, fcw=0.00025, amplitude=64.0)
    sc.commit(0)
    sc.acquire(0)
    sc.rotation([0], 3000, 4, strobe_every=1)
    # The reset comes in the middle of this slot, after its first dump
    sc.slot(0, 1300, last=False)
    sc.reset(6, TRK_TRACKED, 0, 0xFF, "TRK_TRACKED in the first cycle after reset")
    sc.read(trk_reg(0, TRK_STATUS), 0, MASK32, "TRK_STATUS after reset")
    sc.read(trk_reg(0, TRK_GAINS), RESET_GAINS, MASK32, "TRK_GAINS reset value")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS after reset")
    sc.read(IRQ_STATUS, 0, MASK32, "IRQ_STATUS after reset")
    # The sample counter restarts, so the signal gets a new time base
    sc.signals[0] = TrackSignal(code_of(17), 1, code_phase=70000.75, fcw=-0.00015, amplitude=64.0)
    sc.slot(0, 2000)
    sc.idle(100)
    sc.strobe_at(sc.count - 50, tag="after reset")
    sc.stream()
    sc.say("new acquisition and handoff after the reset")
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.commit(0)
    sc.acquire(0)
    sc.rotation([0], 3000, 4, strobe_every=1)
    sc.stream()


def test_reset_one_edge(sc, args):
    after = args.get("after", "handoff")
    sc.say("reset of one clock edge after link 4 was %s" % (
        "stopped" if after == "stop" else "handed off and tracked"))
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[4] = TrackSignal(code_of(17), 1, code_phase=8765.25, fcw=0.0002, amplitude=64.0, carrier_phase=0.4)
    sc.commit(4)
    sc.acquire(4)
    sc.rotation([4], 3000, 2, strobe_every=1)
    sc.stream()
    # Let the last strobe's records leave before the reset empties the record FIFO
    sc.wait(2000)
    if after == "stop":
        sc.stop(4)
        sc.read(trk_reg(4, TRK_STATUS), OFF, 7, "link 4 off after the stop")
    sc.reset_write_read(1, IRQ_ENABLE, 0x1FF, IRQ_ENABLE, "first cycle after a reset of one edge")
    sc.registers("after a reset of one edge")
    # The sample counter restarts, so the signal gets a new time base
    sc.signals[4] = TrackSignal(code_of(17), 1, code_phase=51000.5, fcw=-0.0001, amplitude=64.0)
    sc.slot(4, 3000)
    sc.idle(100)
    sc.strobe_at(sc.count - 50, tag="after reset")
    sc.stream()
    sc.read(TRK_TRACKED, 0, 0xFF, "no link tracked after the reset")
    sc.say("new acquisition and handoff after the reset")
    sc.commit(4)
    sc.acquire(4)
    sc.rotation([4], 3000, 3, strobe_every=1)
    sc.stream()


# Slotted schedules

# Carrier step of the acquisitions that hand the slotted links off, and the slot schedule
SLOTTED_STEP = 1 << 20
# Code Doppler per carrier cycle of the slotted links
AID_RATIO = 2.0 ** -7
SLOT_LENGTH = 4500
FRAME = 36000
# Rounds after a link first reaches track from which its records must show track and the injected delay
SETTLE_ROUNDS = 1
# Slots of every link in track after the last one locks
HOLD_ROUNDS = 21
NOISE_SIGMA = 30.0


def signed32(value):
    return (int(value) + (1 << 31)) % (1 << 32) - (1 << 31)


def slotted_signals(sc, links, amplitude, snr_db=None):
    """Signals of the links, each with its own code, delay, carrier and code Doppler and carrier phase."""
    for n, link in enumerate(links):
        degree = (17, 18, 20)[n % 3]
        code = code_of(degree, init=1 + 6 * n)
        sc.signals[link] = TrackSignal(code, 1, code_phase=3000 + 9973 * n + (29 * n + 5) / 256.0,
                                       fcw=-0.0015 + 0.00043 * n, aid_ratio=AID_RATIO, amplitude=amplitude,
                                       carrier_phase=0.9 * n, noise=snr_db is not None, snr_db=snr_db or 0.0,
                                       seed=100 + link)


def hand_off_slotted(sc, links, log2n=10):
    """Acquire every link in turn, each bin centre off the signal by up to 0.44 of the carrier step."""
    for n, link in enumerate(links):
        sig = sc.signals[link]
        offset = int(((3 * n) % 8 - 3.5) / 8.0 * SLOTTED_STEP)
        sc.acquire(link, log2n=log2n, step_fcw=SLOTTED_STEP, center=int(round(sig.fcw * 2 ** 32)) + offset)


def commit_slotted(sc, links, gains=RESET_GAINS, periods=RESET_PERIODS, cn0_thr=CN0_THR, freq_thr=RESET_FREQ_THR):
    for link in links:
        sc.commit(link, periods=periods, gains=gains, aid=int(round(AID_RATIO * 2 ** 32)), cn0_thr=cn0_thr,
                  freq_thr=freq_thr)


def check_states(sc, links, what, require=None):
    """Let the loops finish, then compare TRK_STATUS of every link with the model."""
    sc.stream()
    sc.wait(3000)
    for link in links:
        sc.expect_status(link, what, require)


def run_slotted(sc, links, max_rounds, hold=HOLD_ROUNDS, frame=FRAME, lengths=None, kinds=None,
                check_every=5, bounds=None, last=True):
    """Slots of the links in turn, one per link in every frame, with a strobe in each slot, until every
    link has been in track for hold rounds. Returns the round in which each link first reached track.

    With bounds (slots, hold), TRK_STATUS of every link is sampled after each round, and the run ends
    once the testbench check of track within slots rounds, held for hold more, is settled for every link.
    """
    per = frame // len(links)
    locked = {}
    rounds = 0
    while True:
        settled = [link for link in links if link in locked and rounds >= locked[link] + SETTLE_ROUNDS]
        for link in links:
            size = lengths(link, rounds) if lengths else SLOT_LENGTH
            kind = kinds(link, rounds) if kinds else "signal"
            start = sc.slot(link, size, kind, last=last, sigma=NOISE_SIGMA)
            if per > size:
                sc.idle(per - size)
            offset = int(sc.rng.integers(64, min(size, per - 1200 - 64)))
            sc.strobe_at(start + offset, settle=settled, tag="slotted")
        rounds += 1
        sc.model_to(sc.count)
        for link in links:
            if link not in locked and sc.tracker.state[link] == TRACK:
                locked[link] = rounds
                sc.say("model: link %d in track after %d rounds" % (link, rounds))
        if bounds:
            sc.sample_status(links, "round %d" % rounds)
            if all(sc.track_decided(link, 0, *bounds) for link in links):
                break
        elif check_every and rounds % check_every == 0:
            check_states(sc, links, "round %d" % rounds)
        if not bounds and len(locked) == len(links) and rounds >= max(locked.values()) + hold:
            break
        if rounds >= max_rounds:
            print("model: links %s not in track for %d rounds after %d rounds" % (
                [link for link in links if link not in locked or rounds < locked[link] + hold], hold, rounds))
            break
    # The model must hold track once reached, with no lock loss
    for link in links:
        states = [v.ctx.state for v in sc.tracker.versions[link] if v.source == "live"]
        first = states.index(TRACK) if TRACK in states else None
        left = 0 if first is None else sum(1 for state in states[first:] if state != TRACK)
        sc.say("model: link %d, %d live writes, first in track at write %s, %d writes out of track after it" % (
            link, len(states), first, left))
    lost = [event for event in sc.tracker.lost if event[0] in links]
    if lost:
        print("model: lock lost %s" % lost)
    if bounds:
        for link in links:
            sc.check_track(link, 0, bounds[0], bounds[1], "pull-in in the slot schedule")
    return locked, rounds


def test_slotted(sc, args):
    count = int(args.get("links", "8"))
    links = list(range(count)) if count == 8 else [1, 6][:count]
    if "link_list" in args:
        links = [int(word) for word in args["link_list"].split(",")]
        count = len(links)
    periods = int(args.get("periods", "0x%x" % RESET_PERIODS), 0)
    cn0_thr = int(args.get("cn0_thr", "0x%x" % CN0_THR), 0)
    bounds = None
    if "track_slots" in args:
        bounds = (int(args["track_slots"]), int(args.get("hold_slots", "20")))
    snr = args.get("snr")
    snr_db = float(snr) if snr is not None else None
    amplitude = float(args.get("amplitude", "96" if snr_db is None else "32"))
    gains = int(args.get("gains", "0x%x" % RESET_GAINS), 0)
    uneven = args.get("uneven", "0") == "1"
    max_rounds = int(args.get("rounds", "40"))
    slot = int(args.get("slot", str(SLOT_LENGTH)))
    frame = int(args.get("frame", str(FRAME)))
    freq_thr = int(args.get("freq_thr", "0x%x" % RESET_FREQ_THR), 0)
    marked = args.get("no_last", "0") != "1"
    sc.say("%d links in turn, slots of %d samples in every %d, %s, %d LSB, periods 0x%08x, gains 0x%08x, "
           "TRK_FREQ_THR 0x%08x%s%s" % (
               count, slot, frame, "noise-free" if snr_db is None else "%g dB per sample" % snr_db, amplitude,
               periods, gains, freq_thr, ", uneven slots that end just after a period starts" if uneven else "",
               "" if marked else ", slots ended by tuser[3] falling without tlast"))
    rule = max(1 << Settings(periods).t, 1 << Settings(periods).t_pull)
    if not uneven and slot < 3 * rule:
        sc.say("slots of %d samples hold fewer than three periods of %d" % (slot, rule))
    if bounds:
        sc.say("every link must reach track within %d of its slots and hold it with both locks for %d more" %
               bounds)
    sc.write(IRQ_ENABLE, 0x1FF)
    slotted_signals(sc, links, amplitude, snr_db)
    commit_slotted(sc, links, gains, periods, cn0_thr, freq_thr)
    # Noise needs the longer coherent capture of N = 2,048 for a detection
    hand_off_slotted(sc, links, 10 if snr_db is None else 11)
    sc.settle_state = TRACK
    if snr_db is not None:
        # Noise sets the spread; this bound only catches a slip of the code phase
        sc.phase_tolerance = 64 << 24
        sc.fcw_tolerance = 1 << 20
        sc.rate_tolerance = 1 << 16
    def lengths(link, number):
        return slot

    if uneven:
        # Whole periods and a few samples more, most of them fewer than the 256 that a dump needs at reset
        tails = (3, 17, 1, 60, 130, 255, 400, 9, 700, 31)

        def lengths(link, number):
            return 1024 * (3 + (number + link) % 2) + tails[(number * 3 + link) % len(tails)]
    if not marked:
        ends = [lengths(link, 0) for link in links]
        if any(length % (1 << Settings(periods).t_pull) or length >= frame // count for length in ends):
            raise SystemExit("slots without tlast must end on a period boundary before an idle beat")
    run_slotted(sc, links, max_rounds, frame=frame, lengths=lengths, bounds=bounds, last=marked)
    if not marked:
        marks = [dump for dump in sc.tracker.dumps if dump.get("end_mark")]
        sc.say("model: %d slot ends on a period boundary without tlast, %d of them close a block" % (
            len(marks), sum(1 for dump in marks if dump["block"])))
        if not any(dump["block"] for dump in marks):
            raise SystemExit("model: no slot end closes a block")
    if "hold_closures" in args:
        for link in links:
            sc.check_hold(link, 0, "held in the slot schedule", int(args["hold_closures"]),
                          int(args.get("hold_falls", "0")))
    sc.say("every link in track")
    check_states(sc, links, "end", require=TRACK)
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(TRK_TRACKED, sum(1 << link for link in links), 0xFF, "every link tracked")
    skipped = {link: sc.tracker.ctx[link].skipped for link in links}
    sc.say("model: dumps left out %s" % skipped)
    if uneven and not any(skipped.values()):
        raise SystemExit("model: no dump left out with uneven slots")


def test_slotted_loss(sc, args):
    links = [2, 5]
    removals = [int(word) for word in args.get("removed", "2,12").split(",")]
    sc.say("two links in turn, link 2's signal replaced by noise for %s slots, then restored" % removals)
    sc.write(IRQ_ENABLE, 0x1FF)
    slotted_signals(sc, links, 96.0)
    commit_slotted(sc, links)
    hand_off_slotted(sc, links)
    sc.settle_state = TRACK
    run_slotted(sc, links, 40, hold=2)
    check_states(sc, links, "before the removal", require=TRACK)
    for removed in removals:
        sc.write(IRQ_STATUS, 0x1FF)
        lost_before = len(sc.tracker.lost)
        path = []
        # Slots of noise, then of signal until the model is back in track or has lost the link
        for number in range(removed + 10):
            kind = "noise" if number < removed else "signal"
            for link in links:
                start = sc.slot(link, SLOT_LENGTH, kind if link == 2 else "signal", sigma=NOISE_SIGMA)
                sc.idle(FRAME // 2 - SLOT_LENGTH)
                sc.strobe_at(start + 2000, tag="removal")
            sc.stream()
            sc.wait(3000)
            path.append(sc.expect_status(2, "%s slot %d" % (kind, number)))
            if path[-1] == LOST or (number >= removed + 2 and path[-1] == TRACK):
                break
        lost = [event for event in sc.tracker.lost[lost_before:] if event[0] == 2]
        sc.say("model: link 2 states after each slot of a removal of %d slots: %s, lock lost at %s" % (
            removed, path, [event[1] for event in lost]))
        sc.read(IRQ_STATUS, (1 << IRQ_LOST) if lost else 0, 1 << IRQ_LOST,
                "interrupt 4 %s" % ("raised" if lost else "not raised"))
        if lost:
            sc.read(TRK_TRACKED, 0, 1 << 2, "link 2 no longer tracked")
            break
    sc.expect_status(5, "link 5 unaffected", require=TRACK)


# False lock and carrier steps in the slot schedule

# Alias spacing of the carrier across a link's slot gap G: a carrier that many cycles per sample off
# turns by half a cycle from one slot start to the next, which the Costas loop cannot see
ALIAS_SPACING = 1.0 / (2 * FRAME)


def move_carrier(sc, link, spacings, at, count=SLOT_LENGTH):
    """A slot of the link whose carrier moves by spacings alias spacings at beat at of the slot.

    The new carrier takes the old one's phase at the beat where it moves, so a move at the slot start
    lines the phase up at every later slot start with what the tracker carries over the gaps.
    """
    old = sc.signals[link]
    new = copy.copy(old)
    new.fcw = old.fcw + spacings * ALIAS_SPACING
    moved = sc.time + at
    new.carrier_phase = 2 * np.pi * (old.carrier_at(moved) - new.fcw * moved)
    parts = []
    if at > 0:
        parts.append(generate(old, at, sc.time)[1:])
    parts.append(generate(new, count - at, moved)[1:])
    sc.signals[link] = new
    i8 = np.concatenate([part[0] for part in parts])
    q8 = np.concatenate([part[1] for part in parts])
    return sc.append(link, count, True, True, i8, q8)


def schedule_round(sc, links, settle=(), moves=None):
    """One slot of every link in its turn in the frame, each with a strobe inside it."""
    per = FRAME // len(links)
    for link in links:
        if moves and link in moves:
            start = move_carrier(sc, link, *moves[link])
        else:
            start = sc.slot(link, SLOT_LENGTH, sigma=NOISE_SIGMA)
        sc.idle(per - SLOT_LENGTH)
        offset = int(sc.rng.integers(64, SLOT_LENGTH - 64))
        sc.strobe_at(start + offset, settle=[link] if link in settle else (), tag="schedule")


def test_false_lock(sc, args):
    spacings = int(args.get("spacings", "1"))
    at = int(args.get("move_at", "0"))
    snr = args.get("snr")
    snr_db = float(snr) if snr is not None else None
    amplitude = 96.0 if snr_db is None else 32.0
    gains = int(args.get("gains", "0x%x" % RESET_GAINS), 0)
    # The links only have to be in track before their carriers move; the pull-in bound is checked by the
    # slot-schedule tests
    pull_slots = int(args.get("pull_slots", "60"))
    clear_slots = int(args.get("clear_slots", "16"))
    track_slots = int(args.get("track_slots", "60"))
    hold = int(args.get("hold_slots", "5"))
    links = [2, 5]
    signs = {2: 1, 5: -1}
    word = ALIAS_SPACING * 2 ** 32
    sc.say("two links in turn, slots of %d samples in every %d, %s, %d LSB; after track, each carrier moves by "
           "%d alias spacings of %.0f carrier word units (link 2 up, link 5 down) %s" % (
               SLOT_LENGTH, FRAME, "noise-free" if snr_db is None else "%g dB per sample" % snr_db, amplitude,
               spacings, word, "at its slot start, phase lined up" if at == 0 else "at beat %d of a slot" % at))
    sc.write(IRQ_ENABLE, 0x1FF)
    for link in links:
        sc.read(trk_reg(link, TRK_FREQ_THR), RESET_FREQ_THR, MASK32, "TRK_FREQ_THR of link %d at reset" % link)
    for n, link in enumerate(links):
        sc.signals[link] = TrackSignal(code_of((17, 18)[n], init=3 + 5 * n), 1,
                                       code_phase=7000 + 12345 * n + (61 * n + 17) / 256.0,
                                       fcw=0.0004 - 0.0009 * n, amplitude=amplitude, carrier_phase=1.3 + n,
                                       noise=snr_db is not None, snr_db=snr_db or 0.0, seed=300 + link)
        sc.commit(link, periods=RESET_PERIODS, gains=gains)
    for n, link in enumerate(links):
        sig = sc.signals[link]
        offset = int((0.3 - 0.6 * n) * SLOTTED_STEP)
        sc.acquire(link, log2n=10 if snr_db is None else 11, step_fcw=SLOTTED_STEP,
                   center=int(round(sig.fcw * 2 ** 32)) + offset)
    if snr_db is not None:
        sc.phase_tolerance = 64 << 24
    else:
        sc.phase_tolerance = 4 << 24
    # A frequency word a quarter of the spacing off is closer to the true carrier than to any alias
    sc.fcw_tolerance = int(word / 4)
    sc.settle_state = TRACK

    sc.say("pull-in before the carriers move")
    rounds = 0
    while rounds < pull_slots + 2:
        schedule_round(sc, links)
        rounds += 1
        sc.sample_status(links, "pull-in round %d" % rounds)
        if all(sc.track_decided(link, 0, pull_slots, 2) for link in links):
            break
    for link in links:
        sc.check_track(link, 0, pull_slots, 2, "in track before the carrier moves")

    sc.say("carriers move by %d alias spacings" % spacings)
    start = {link: sc.samples(link) for link in links}
    moves = {link: (signs[link] * spacings, at) for link in links}
    back = {}
    rounds = 0
    while True:
        settle = [link for link in links if link in back and rounds > back[link]]
        schedule_round(sc, links, settle=settle, moves=moves)
        moves = None
        rounds += 1
        sc.sample_status(links, "round %d after the move" % rounds)
        for link in links:
            if link not in back and sc.first_track(link, start[link], after_clear=True) is not None:
                back[link] = rounds
        if all(sc.track_decided(link, start[link], track_slots, hold, after_clear=True) for link in links):
            break
    for link in links:
        sc.check_clear(link, start[link], clear_slots, "carrier moved by %d spacings" % spacings)
        sc.check_track(link, start[link], track_slots, hold, "carrier moved by %d spacings" % spacings,
                       after_clear=True)
        fcw = signed32(sc.tracker.ctx[link].pll_int)
        truth = sc.signals[link].fcw * 2 ** 32
        sc.say("model: link %d ends with pll_int %d against the true carrier %.0f (%.2f spacings off)" % (
            link, fcw, truth, (fcw - truth) / word))
    check_states(sc, links, "end")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(TRK_TRACKED, sum(1 << link for link in links), 0xFF, "both links tracked")


# Handoffs a whole number of alias spacings off

def test_handoff_alias(sc, args):
    log2n = int(args.get("log2n", "10"))
    spacings = [int(word) for word in args.get("spacings", "0,1,2").split(",")]
    links = [int(word) for word in args.get("link_list", "1,4,6").split(",")]
    snr_db = float(args.get("snr", "-10"))
    bound = int(args.get("track_slots", "30"))
    hold = int(args.get("hold_slots", "20"))
    word = ALIAS_SPACING * 2 ** 32
    reset = Settings()
    sc.say("%d links in turn, slots of %d samples in every %d, %g dB per sample, handed off at N %d with the "
           "carrier word %s alias spacings of %.0f off, reset settings" % (
               len(links), SLOT_LENGTH, FRAME, snr_db, 1 << log2n, ",".join(str(n) for n in spacings), word))
    sc.say("no record with carrier lock may carry a word nearer an alias than the true carrier, and every link "
           "must reach track within %d slots and hold it for %d" % (bound, hold))
    sc.write(IRQ_ENABLE, 0x1FF)
    truth = {}
    for n, link in enumerate(links):
        sc.signals[link] = TrackSignal(code_of((17, 18, 20)[n % 3], init=7 + 4 * n), 1,
                                       code_phase=5000 + 23456 * n + (41 * n + 9) / 256.0,
                                       fcw=0.0006 - 0.0005 * n, amplitude=32.0, carrier_phase=0.4 + n,
                                       noise=True, snr_db=snr_db, seed=500 + link)
        truth[link] = int(round(sc.signals[link].fcw * 2 ** 32))
        sc.commit(link, periods=reset.periods, gains=reset.gains, cn0_thr=reset.cn0_word)
    for link, offset in zip(links, spacings):
        center = truth[link] + int(round(offset * word))
        _, outcome = sc.acquire(link, log2n=log2n, step_fcw=SLOTTED_STEP, center=center)
        handed = signed32(outcome["fcw"] - truth[link])
        sc.say("model: link %d handed off %.2f alias spacings off the true carrier" % (link, handed / word))
        print("model: link %d handed off %.2f alias spacings off the true carrier" % (link, handed / word))
        if abs(handed - offset * word) > word / 8:
            raise SystemExit("model: link %d handed off %.2f spacings off, not %d" % (link, handed / word, offset))
        sc.alias_links[link] = (truth[link], int(word / 2))
    sc.phase_tolerance = 64 << 24
    sc.fcw_tolerance = int(word / 4)
    sc.rate_tolerance = 1 << 16
    sc.settle_state = TRACK

    tracked = {}
    wrong = {link: 0 for link in links}
    rounds = 0
    while True:
        settle = [link for link in links if link in tracked and rounds > tracked[link]]
        schedule_round(sc, links, settle=settle)
        rounds += 1
        sc.sample_status(links, "round %d" % rounds)
        for link in links:
            ctx = sc.tracker.ctx[link]
            error = signed32(ctx.pll_int - truth[link])
            if ctx.carrier_lock and abs(error) > word / 2:
                wrong[link] += 1
            sc.say("model: round %d, link %d: state %d, locks %d/%d, indicator %+.3e (%+.2f spacings), slots %d, "
                   "gate %d, integrator %+.2f spacings off" % (
                       rounds, link, sc.tracker.state[link], ctx.code_lock, ctx.carrier_lock,
                       signed32(ctx.freq) / 2.0 ** 32, signed32(ctx.freq) / word, ctx.slots, ctx.gate,
                       error / word))
            if link not in tracked and sc.first_track(link, 0) is not None:
                tracked[link] = rounds
        if all(sc.track_decided(link, 0, bound, hold) for link in links):
            break
    for link, offset in zip(links, spacings):
        sc.check_track(link, 0, bound, hold, "handoff %d spacings off" % offset)
        sc.say("model: link %d, carrier lock at a wrong alias after %d slots" % (link, wrong[link]))
        print("model: link %d: carrier lock at a wrong alias after %d slots" % (link, wrong[link]))
    check_states(sc, links, "end")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(TRK_TRACKED, sum(1 << link for link in links), 0xFF, "every link tracked")


# Slots without a pair of full dumps

def no_pair_slot(sc, link, length, number):
    """A live slot of fewer than two full dumps, checked in the model against the stated behaviour."""
    sc.model_to(sc.count)
    before = sc.tracker.ctx[link].copy()
    dumps_before = len(sc.tracker.dumps)
    start = sc.slot(link, length, sigma=NOISE_SIGMA)
    sc.idle(FRAME // 2 - length)
    sc.strobe_at(start + int(sc.rng.integers(16, length - 16)), tag="no pair")
    sc.model_to(sc.count)
    after = sc.tracker.ctx[link]
    dumps = [dump for dump in sc.tracker.dumps[dumps_before:] if dump["link"] == link]
    first = dumps[0]["terms"]
    # Integrator term of the first dump, from the rule of the slot-rate loop
    term = 0
    if first["take"]:
        shift = dumps[0]["log2t"] + first["weight"] + first["gap"] + (before.sched if first["slot_rate"] else 0)
        if not first["slot_rate"]:
            shift = dumps[0]["log2t"] + sc.settings[link].ki + first["weight"]
        term = (first["phi"] << 16) >> shift
    faults = []
    if sum(1 for dump in dumps if dump["full"]) >= 2:
        faults.append("two full dumps")
    if any((dump["terms"] or {}).get("block") for dump in dumps):
        faults.append("a block closed")
    for name in ("slots", "carrier_lock", "carrier_count"):
        if getattr(after, name) != getattr(before, name):
            faults.append("%s moved from %d to %d" % (name, getattr(before, name), getattr(after, name)))
    # Only the first dump's phase condition may shut the gate, and only a slot-rate term moves the schedule
    shut = first["slot_rate"] and before.gate and not first["take"]
    sched = before.sched
    if shut:
        sched = 0
    elif first["slot_rate"] and first["take"]:
        sched = min(sc.settings[link].ks, before.sched + 1)
    if (after.gate, after.sched) != (0 if shut else before.gate, sched):
        faults.append("gate and schedule %d/%d, expected %d/%d" % (after.gate, after.sched, 0 if shut else before.gate,
                                                                  sched))
    moved = signed32(after.pll_int - before.pll_int)
    if moved != term:
        faults.append("integrator moved by %d, not by the first dump's term %d" % (moved, term))
    # The indicator takes only the integrator's own term, as every integrator step is taken from it
    if signed32(after.freq - before.freq) != -term:
        faults.append("indicator moved by %d, not by the integrator term %d" % (signed32(after.freq - before.freq),
                                                                                 -term))
    if first["step"] != first["phi"]:
        faults.append("first dump answered step %d, not its phase %d" % (first["step"], first["phi"]))
    if after.cphase != (dumps[-1]["cphase"] + (first["step"] << 16)) & MASK32:
        faults.append("written carrier phase without the pending step")
    sc.say("model: slot %d of %d samples, link %d: %d dumps, step %d, integrator and indicator %+d (slot-rate "
           "term), slots %d, indicator %d, gate %d, carrier lock %d count %d%s" % (
               number, length, link, len(dumps), first["step"], moved, after.slots, signed32(after.freq), after.gate,
               after.carrier_lock, after.carrier_count, "" if not faults else ", " + "; ".join(faults)))
    if faults:
        raise SystemExit("model: slot %d of link %d without a pair: %s" % (number, link, "; ".join(faults)))
    return first["step"]


def test_no_pair(sc, args):
    links = [3, 5]
    lengths = [int(word) for word in args.get("lengths", "1724,1124,1024,2000,1300").split(",")]
    slots = int(args.get("slots", "10"))
    bound = int(args.get("track_slots", "30"))
    sc.say("two links in turn at -10 dB per sample, reset settings; slots of %s samples, which hold fewer than "
           "two full dumps, move neither the indicator nor its count, take no FLL step and decide no carrier "
           "lock, and their first dump still answers with a phase step" % ",".join(str(n) for n in lengths))
    sc.write(IRQ_ENABLE, 0x1FF)
    slotted_signals(sc, links, 32.0, -10.0)
    reset = Settings()
    for link in links:
        sc.commit(link, periods=reset.periods, gains=reset.gains, cn0_thr=reset.cn0_word,
                  aid=int(round(AID_RATIO * 2 ** 32)))
    hand_off_slotted(sc, links, 11)
    sc.phase_tolerance = 64 << 24
    sc.fcw_tolerance = 1 << 20
    sc.rate_tolerance = 1 << 16

    sc.say("link 3 pulls in on full slots, link 5 has only slots without a pair")
    steps = 0
    number = 0
    for rounds in range(1, bound + 3):
        start = sc.slot(3, SLOT_LENGTH, sigma=NOISE_SIGMA)
        sc.idle(FRAME // 2 - SLOT_LENGTH)
        sc.strobe_at(start + int(sc.rng.integers(64, SLOT_LENGTH - 64)), tag="pull-in")
        steps += no_pair_slot(sc, 5, lengths[number % len(lengths)], number) != 0
        number += 1
        sc.sample_status(links, "round %d" % rounds)
        sc.read(trk_reg(5, TRK_STATUS), PULL | 0x10, 0x37, "round %d: link 5 in state 2 with code lock and "
                "without carrier lock" % rounds)
        if sc.track_decided(3, 0, bound, 2):
            break
    sc.check_track(3, 0, bound, 2, "full slots beside slots without a pair")
    pass_word = sc.tracker.ctx[5].pll_int
    sc.say("model: link 5 keeps the integrator of its pass, %d, and the gate shut" % signed32(pass_word))

    sc.say("link 3 in track on slots without a pair: no carrier lock decision, so track holds")
    mark = sc.samples(3)
    for rounds in range(slots):
        steps += no_pair_slot(sc, 3, lengths[number % len(lengths)], number) != 0
        number += 1
        steps += no_pair_slot(sc, 5, lengths[number % len(lengths)], number) != 0
        number += 1
        sc.sample_status(links, "slots without a pair, round %d" % (rounds + 1))
        sc.read(trk_reg(3, TRK_STATUS), TRACK | 0x30, 0x37, "link 3 holds state 3 with both locks")
        sc.read(trk_reg(5, TRK_STATUS), PULL | 0x10, 0x37, "link 5 in state 2 without carrier lock")
    if sc.tracker.ctx[5].pll_int != pass_word or sc.tracker.ctx[5].slots != 0:
        raise SystemExit("model: link 5 moved off its pass's integrator or counted a slot")
    sc.check_track(3, mark, 1, slots - 1, "held on slots without a pair")
    print("model: %d slots without a pair, %d of them answered with a phase step other than 0" % (number, steps))
    if steps == 0:
        raise SystemExit("model: no slot without a pair answered with a phase step")

    sc.say("slots of exactly two periods form one pair, and the block closes on the last dump")
    for rounds in range(2):
        for link in links:
            sc.model_to(sc.count)
            count = sc.tracker.ctx[link].slots
            start = sc.slot(link, 2 << reset.t_pull if link == 5 else 2 << reset.t, sigma=NOISE_SIGMA)
            sc.idle(FRAME // 2 - (2 << reset.t))
            sc.strobe_at(start + 1500, tag="two periods")
            sc.model_to(sc.count)
            if sc.tracker.ctx[link].slots != min(15, count + 1):
                raise SystemExit("model: a slot of two periods of link %d left the indicator count at %d" % (
                    link, sc.tracker.ctx[link].slots))
        sc.sample_status(links, "two periods, round %d" % (rounds + 1))

    sc.say("link 5 on full slots: it pulls in")
    mark = sc.samples(5)
    for rounds in range(bound + 2):
        for link in links:
            start = sc.slot(link, SLOT_LENGTH, sigma=NOISE_SIGMA)
            sc.idle(FRAME // 2 - SLOT_LENGTH)
            sc.strobe_at(start + int(sc.rng.integers(64, SLOT_LENGTH - 64)), tag="full")
        sc.sample_status(links, "full slots, round %d" % (rounds + 1))
        if sc.track_decided(5, mark, bound, 2):
            break
    sc.check_track(5, mark, bound, 2, "full slots after slots without a pair")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")


# Pull-in at the acquisition's Doppler steps

def acquisition_step(log2n, log2k):
    """Carrier step of the acquisition, 1/(2NK) cycle per sample, and the largest a handoff job may use."""
    return 1 << (31 - log2n - log2k)


def step_signal(sc, link, log2n, log2k, sign, step, center, code_phase, amplitude):
    """A signal whose refined bin leaves a carrier residual of about half a step with the wanted sign."""
    for back in (1 / 64.0, 1 / 32.0, 1 / 16.0, 1 / 8.0):
        word = center + sign * step * (0.5 - back)
        signal = TrackSignal(code_of(17), 1 << log2k, code_phase=code_phase, amplitude=amplitude,
                             fcw=word / 2.0 ** 32, carrier_phase=0.5 + link)
        trial = Scenario("trial", 1)
        trial.verbose = False
        trial.signals = {link: signal}
        trial.time = sc.time
        _, outcome = trial.acquire(link, log2n=log2n, log2k=log2k, step_fcw=step, center=center)
        residual = signed32(round(word) - outcome["fcw"])
        if residual * sign > 0:
            print("link %d: carrier residual %d, %.3f of the step %d" % (link, residual, residual / float(step), step))
            return signal
    raise SystemExit("model: no residual of sign %d near half a step" % sign)


def reason15_checks(sc, link, log2n, log2k):
    """A handoff job just above the step limit is refused with reason 15, one at it is accepted."""
    limit = acquisition_step(log2n, log2k)
    job = {"link": link, "log2n": log2n, "folds": 4, "log2k": log2k, "nth": 2, "handoff": 1,
           "step": coverage(4, 2, log2n), "win_start": 0, "span": 2048, "ref_time": 0, "center_fcw": 0,
           "step_fcw": limit + 1, "bins": 1, "excl": 16, "peak_thr": 0, "conf_thr": 1000, "budget": 0}
    code = code_of(17)
    if check_job(job, code) != 15:
        raise SystemExit("model: step %d at N %d K %d not refused with reason 15" % (limit + 1, 1 << log2n,
                                                                                      1 << log2k))
    sc.write(IRQ_STATUS, 0x1FF)
    sc.write_job(job)
    sc.submit(0x102 | (15 << 4), "N %d K %d step %d, above 2^%d, reason 15" % (
        1 << log2n, 1 << log2k, limit + 1, 31 - log2n - log2k))
    sc.read(IRQ_STATUS, 1 << IRQ_REJECTED, 1 << IRQ_REJECTED, "interrupt 3 rejected")
    job["step_fcw"] = limit
    if check_job(job, code) != 0:
        raise SystemExit("model: step at the limit refused")
    sc.write_job(job)
    sc.submit(JOB_ACCEPTED, "N %d K %d step %d at the limit" % (1 << log2n, 1 << log2k, limit))
    sc.abort(link)
    # The same step is no handoff limit for a job that does not hand off
    job["step_fcw"] = 4 * limit
    job["handoff"] = 0
    sc.write_job(job)
    sc.submit(JOB_ACCEPTED, "N %d K %d step %d without handoff" % (1 << log2n, 1 << log2k, 4 * limit))
    sc.abort(link)


def pull_in_slots(sc, link, max_slots, frame=9000, extra=2):
    """Single-link slots until the model has the link in track for extra more slots."""
    for number in range(max_slots):
        start = sc.slot(link, SLOT_LENGTH)
        sc.idle(frame - SLOT_LENGTH)
        sc.strobe_at(start + 3000, tag="pull-in")
        sc.model_to(sc.count)
        if sc.tracker.state[link] == TRACK:
            extra -= 1
            if extra < 0:
                sc.say("model: link %d in track, %d live slots after the handoff" % (link, number + 1))
                return number + 1
    sc.say("model: link %d not in track after %d live slots (state %d)" % (link, max_slots, sc.tracker.state[link]))
    return None


def test_pullin_steps(sc, args):
    log2n = int(args.get("log2n", "10"))
    amplitude = float(args.get("amplitude", "96"))
    max_slots = int(args.get("slots", "24"))
    ks = [log2k for log2k in range(3) if log2n + log2k <= 14]
    sc.say("handoff at plus and minus half the acquisition step 2^32/(2NK), N %d, K of %s" % (
        1 << log2n, [1 << log2k for log2k in ks]))
    sc.write(IRQ_ENABLE, 0x1FF)
    center = 0x00100000
    link = 0
    for log2k in ks:
        step = acquisition_step(log2n, log2k)
        for sign in (1, -1):
            sc.say("link %d: N %d K %d, step %d, residual of sign %d" % (link, 1 << log2n, 1 << log2k, step, sign))
            sc.commit(link, periods=RESET_PERIODS, gains=RESET_GAINS)
            sc.signals[link] = step_signal(sc, link, log2n, log2k, sign, step, center, 3000.3 + 17001 * link,
                                           amplitude)
            sc.acquire(link, log2n=log2n, log2k=log2k, step_fcw=step, center=center)
            pull_in_slots(sc, link, max_slots)
            check_states(sc, [link], "after pull-in", require=TRACK)
            sc.stop(link)
            sc.read(TRK_TRACKED, 0, 1 << link, "link %d stopped" % link)
            link += 1
    sc.say("reason 15 at each K, with the longest pull-in period committed")
    sc.commit(7, periods=0x00020F0A)
    for log2k in ks:
        reason15_checks(sc, 7, log2n, log2k)


# Handoff pass beside a live link

def test_pass_beside_live(sc, args):
    log2n = int(args.get("log2n", "12"))
    log2k = int(args.get("log2k", "2"))
    limit = int(args.get("pass_cycles", "70000"))
    if sc.perturb == "pass_cycles":
        limit = 10000
    live, other = 1, 5
    sc.say("handoff pass at N %d K %d (N*K %d) while link %d streams" % (1 << log2n, 1 << log2k,
                                                                        1 << (log2n + log2k), live))
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[live] = TrackSignal(code_of(17), 1, code_phase=777.7, fcw=0.0002, amplitude=96.0)
    sc.signals[other] = TrackSignal(code_of(18, 5), 1 << log2k, code_phase=4321.1, fcw=-0.00004, amplitude=96.0,
                                    carrier_phase=2.5)
    sc.commit(live, periods=RESET_PERIODS, gains=RESET_GAINS)
    sc.commit(other, periods=RESET_PERIODS, gains=RESET_GAINS)
    sc.acquire(live)
    sc.rotation([live], 3500, 4, strobe_every=1)
    sc.stream()
    info, _ = sc.acquire(other, log2n=log2n, log2k=log2k, step_fcw=acquisition_step(log2n, log2k) >> 1,
                         wait_pass=False, background=True)
    sc.join()
    sc.rotation([live], 3500, 80, strobe_every=2)
    sc.stream(background=True)
    sc.poll(res_state(other), 3, 7, 2000000, "link %d detected" % other)
    sc.mark("detected")
    info["confirmed"] = sc.time
    sc.event("handoff", info)
    state = sc.state(other)
    sc.poll(trk_reg(other, TRK_STATUS), state, 7, 400000, "link %d handoff pass ends in state %d" % (other, state))
    sc.since("detected", limit, "handoff pass of N*K %d beside a live link, detection to the end of state 1" %
             (1 << (log2n + log2k)))
    sc.still_streaming("link %d slots still streaming when the pass has ended" % live)
    sc.join()
    sc.say("both links live")
    sc.rotation([live, other], 3500, 8, strobe_every=2)
    check_states(sc, [live, other], "both live")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS, no sample of link %d lost" % live)
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")


# Generations

def stop_in_slot(sc, link, offset, what):
    """A slot of a tracked link, streamed in the background, with a stop at a beat offset into it."""
    start = sc.slot(link, 6000)
    sc.idle(2000)
    sc.strobe_at(sc.count - 600, tag="after stop")
    sc.stream(background=True)
    sc.wait_beat(start + offset)
    sc.say("stop link %d %s, beat %d of its slot" % (link, what, offset))
    sc.stop(link, start + offset)
    sc.wait(600)
    sc.read(trk_reg(link, TRK_STATUS), TRACK if sc.perturb == "stopped" else OFF, 7,
            "link %d off after the stop" % link)
    sc.read(TRK_TRACKED, 0, 1 << link, "TRK_TRACKED of link %d clear" % link)
    sc.still_streaming("the stop came inside the slot")
    sc.join()
    sc.read(trk_reg(link, TRK_STATUS), OFF, 7, "link %d still off after its slot" % link)


def track_again(sc, link, slots=5, **kw):
    """A new job for a stopped link: accepted, detected, handed off and tracked."""
    sc.acquire(link, **kw)
    for number in range(slots):
        start = sc.slot(link, 4500)
        sc.idle(3000)
        sc.strobe_at(start + 2500, tag="again")
    check_states(sc, [link], "link %d tracked again" % link)


def test_generations(sc, args):
    sc.say("stops during a handoff pass, during a live slot and while a dump is in the loop processor")
    sc.write(IRQ_ENABLE, 0x1FF)
    for link, degree in ((2, 17), (4, 18), (6, 20)):
        sc.signals[link] = TrackSignal(code_of(degree, link), 1 << (2 if link == 2 else 0),
                                       code_phase=1000.4 + 30011 * link, fcw=0.00005 * (link - 3), amplitude=96.0,
                                       carrier_phase=link)
        sc.commit(link, periods=RESET_PERIODS, gains=RESET_GAINS)
    for link in (4, 6):
        sc.acquire(link)
        sc.rotation([link], 4500, 3, strobe_every=1)
    sc.stream()

    sc.say("stop during the handoff pass of link 2 (N*K 16,384)")
    info, _ = sc.acquire(2, log2n=12, log2k=2, step_fcw=1 << 16, wait_pass=False)
    sc.poll(res_state(2), 3, 7, 2000000, "link 2 detected")
    sc.poll(trk_reg(2, TRK_STATUS), HANDOFF, 7, 1000, "link 2 in handoff")
    # The pass reads 65,536 samples at one a cycle, so it is still running after 30,000 cycles
    sc.wait(30000)
    sc.read(trk_reg(2, TRK_STATUS), HANDOFF, 7, "link 2 still in its handoff pass")
    info["confirmed"] = sc.time
    sc.event("handoff", info)
    sc.stop(2)
    sc.read(trk_reg(2, TRK_STATUS), OFF, 7, "link 2 off during its pass")
    sc.read(TRK_TRACKED, 0, 1 << 2, "TRK_TRACKED of link 2 clear")
    sc.idle(3000)
    sc.strobe_at(sc.count - 1500, tag="after pass stop")
    sc.stream()
    sc.say("a new job for link 2, submitted while the stopped pass may still run")
    track_again(sc, 2, log2k=2, hold=80000)

    sc.say("stop of link 4 in the middle of a period of a live slot")
    stop_in_slot(sc, 4, 1536, "mid-period")
    track_again(sc, 4)

    for offset in (3, 10, 40, 120):
        sc.say("stop of link 6 %d beats after a period boundary, with the period's dump in the loop" % offset)
        stop_in_slot(sc, 6, 2048 + offset, "after a boundary")
        track_again(sc, 6, slots=3)
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")


# Lock loss on noise at the reset settings

def test_noise_loss(sc, args):
    loss_dumps = int(args["loss_dumps"])
    link = 3
    sc.say("signal of a tracked link replaced by noise at the reset settings, code lock lost within %d dumps" %
           loss_dumps)
    sc.write(IRQ_ENABLE, 0x1FF)
    reset = Settings()
    for offset, value, name in ((TRK_PERIODS, reset.periods, "TRK_PERIODS"), (TRK_GAINS, reset.gains, "TRK_GAINS"),
                                (TRK_PLL_THR, reset.pll_thr, "TRK_PLL_THR"),
                                (TRK_CN0_THR, reset.cn0_word, "TRK_CN0_THR"),
                                (TRK_LOCK_COUNT, RESET_LOCK_COUNT, "TRK_LOCK_COUNT"),
                                (TRK_FREQ_THR, RESET_FREQ_THR, "TRK_FREQ_THR")):
        sc.read(trk_reg(link, offset), value, MASK32, "%s reset value of the model" % name)
    sc.signals[link] = TrackSignal(code_of(17), 1, code_phase=2222.2, fcw=0.00013, amplitude=96.0)
    sc.acquire(link)
    pull_in_slots(sc, link, 24, frame=9000, extra=3)
    check_states(sc, [link], "before the noise", require=TRACK)
    sc.say("noise only from here")
    period = 1 << reset.t
    removal = sc.count
    sc.slot(link, (loss_dumps + 16) * period, "noise", sigma=NOISE_SIGMA)
    sc.idle(GUARD)
    sc.model_to(sc.count)
    lost = [event for event in sc.tracker.lost if event[0] == link]
    if not lost:
        raise SystemExit("model: link %d keeps code lock on noise" % link)
    dumps = (lost[0][1] - int(sc.arrays()["times"][removal])) // period
    sc.say("model: code lock lost at noise dump %d, the specification allows %d" % (dumps, loss_dumps))
    sc.stream(background=True)
    sc.poll(IRQ_STATUS, 1 << IRQ_LOST, 1 << IRQ_LOST, 2 * (loss_dumps + 16) * period + 20000,
            "interrupt 4 lock lost")
    allowed = loss_dumps - 1 if sc.perturb == "loss_dumps" else loss_dumps
    sc.poll_beat(removal, removal + allowed * period + 400, "lock lost within %d dumps of noise" % allowed)
    at = lost[0][1] - int(sc.arrays()["times"][removal]) + removal
    sc.poll_beat(at, at + 400, "lock lost at the dump of the model")
    sc.join()
    sc.wait(3000)
    sc.expect_status(link, "after the loss")
    sc.read(TRK_TRACKED, 0, 1 << link, "link %d no longer tracked" % link)
    sc.say("a new job for the lost link")
    track_again(sc, link)


# Signal that disappears during pull-in

# Beats between a loss dump and the poll that sees its interrupt
LOSS_LATENCY = 600


def commit_periods(sc, link, periods):
    """Commit a link's periods and aiding ratio and leave every other setting at its reset value."""
    aid = int(round(AID_RATIO * 2 ** 32))
    sc.write(trk_reg(link, TRK_PERIODS), periods)
    sc.write(trk_reg(link, TRK_AID), aid)
    sc.write(TRK_CMD, 1 | (link << 4))
    settings = Settings(periods=periods, aid=aid)
    sc.settings[link] = settings
    sc.event("settings", (link, settings))
    return settings


def full_dump_end(starts, length, log2t, number):
    """Beat after the last sample of full dump number (from 1) over slots of length at starts."""
    per_slot = length >> log2t
    slot, within = divmod(number - 1, per_slot)
    if slot >= len(starts):
        return None
    return starts[slot] + ((within + 1) << log2t)


def test_vanish_pullin(sc, args):
    link = int(args.get("link", "6"))
    t_pull = int(args.get("t_pull", "9"))
    signal_slots = int(args.get("signal_slots", "1"))
    noise_slots = int(args.get("noise_slots", "8"))
    frame = int(args.get("frame", str(FRAME)))
    settings = commit_periods(sc, link, (RESET_PERIODS & ~0xF00) | (t_pull << 8))
    loss_dumps = int(args.get("loss_dumps", str(settings.lock_count)))
    period = 1 << settings.t_pull
    sc.say("link %d pulls in on %d-sample periods at -10 dB per sample, reset thresholds (%d in pull-in); its "
           "signal disappears after %d slots of %d in every %d and code lock must be lost within %d full dumps of "
           "noise" % (link, period, settings.code_threshold(PULL), signal_slots, SLOT_LENGTH, frame, loss_dumps))
    sc.write(IRQ_ENABLE, 0x1FF)
    slotted_signals(sc, [link], 32.0, -10.0)
    hand_off_slotted(sc, [link], 11)
    sc.phase_tolerance = 64 << 24
    sc.fcw_tolerance = 1 << 20
    sc.rate_tolerance = 1 << 16

    for number in range(signal_slots):
        start = sc.slot(link, SLOT_LENGTH)
        sc.idle(frame - SLOT_LENGTH)
        sc.strobe_at(start + int(sc.rng.integers(64, SLOT_LENGTH - 64)), tag="signal")
    check_states(sc, [link], "signal slots")
    ctx = sc.tracker.ctx[link]
    if sc.tracker.state[link] != PULL or not ctx.code_lock:
        raise SystemExit("model: link %d is not pulling in with code lock when its signal disappears (state %d)" %
                         (link, sc.tracker.state[link]))
    sc.read(trk_reg(link, TRK_STATUS), PULL | 0x10, 0x17, "link %d pulling in with code lock" % link)

    # Noise of the same power as in the signal slots
    sig = sc.signals[link]
    sigma = sig.amplitude / np.sqrt(10.0 ** (sig.snr_db / 10.0)) / np.sqrt(2.0)
    sc.say("noise only from here, %.1f LSB rms per component" % sigma)
    sc.write(IRQ_STATUS, 0x1FF)
    lost_before = len(sc.tracker.lost)
    removal = sc.count
    starts = []
    for number in range(noise_slots):
        starts.append(sc.slot(link, SLOT_LENGTH, "noise", sigma=sigma))
        sc.idle(frame - SLOT_LENGTH)
        if number < 2:
            sc.strobe_at(starts[-1] + int(sc.rng.integers(64, SLOT_LENGTH - 64)), tag="noise")
    sc.model_to(sc.count)
    times = sc.arrays()["times"]
    lost = [event for event in sc.tracker.lost[lost_before:] if event[0] == link]
    noise_dumps = [dump for dump in sc.tracker.dumps if dump["link"] == link and dump["lane"] == "live"
                   and dump["time"] > int(times[removal]) and dump["full"]]
    bound = full_dump_end(starts, SLOT_LENGTH, settings.t_pull, loss_dumps)
    if bound is None:
        raise SystemExit("%d noise slots hold fewer than %d full dumps" % (noise_slots, loss_dumps))
    if lost:
        at = lost[0][1] - int(times[0])
        counted = sum(1 for dump in noise_dumps if dump["time"] <= lost[0][1])
        sc.say("model: code lock lost at full noise dump %d (beat %d), the specification allows %d (beat %d)" % (
            counted, at, loss_dumps, bound))
        print("model: code lock lost at full noise dump %d, the specification allows %d" % (counted, loss_dumps))
    else:
        at = None
        sc.say("model: code lock kept over %d full dumps of noise, the specification allows %d" % (
            len(noise_dumps), loss_dumps))
        print("model: code lock kept over %d full dumps of noise, the specification allows %d" % (
            len(noise_dumps), loss_dumps))
    sc.stream(background=True)
    sc.poll(IRQ_STATUS, 1 << IRQ_LOST, 1 << IRQ_LOST, noise_slots * (frame + 1000) + 20000,
            "interrupt 4 lock lost")
    allowed = loss_dumps - 1 if sc.perturb == "loss_dumps" else loss_dumps
    sc.poll_beat(removal, full_dump_end(starts, SLOT_LENGTH, settings.t_pull, allowed) + LOSS_LATENCY,
                 "lock lost within %d full dumps of noise" % allowed)
    if at is not None:
        sc.poll_beat(at, at + LOSS_LATENCY, "lock lost at the dump of the model")
    sc.join()
    sc.wait(3000)
    sc.expect_status(link, "after the noise")
    sc.read(trk_reg(link, TRK_STATUS), LOST, 0x17, "link %d lost without code lock" % link)
    sc.read(TRK_TRACKED, 0, 1 << link, "link %d no longer tracked" % link)


# Slots that end on a period boundary without tlast

# Frame of the directed slot-end test: a slot in every BLOCK_FRAME samples
BLOCK_FRAME = 9000


def untagged_block(sc, link, length, what):
    """A slot of whole periods that ends when tuser[3] falls, with the indicator count the rule asks for.

    The slot must close its block as a slot with tlast does, so the count moves by one. The model's own
    count is printed beside it, and the design's is read from its context writes.
    """
    sc.model_to(sc.count)
    before = sc.tracker.ctx[link].copy()
    period = 1 << sc.tracker.settings[link].period_log2(before.state)
    if length % period:
        raise SystemExit("slot of %d samples is not a whole number of %d-sample periods" % (length, period))
    start = sc.slot(link, length, last=False)
    sc.idle(BLOCK_FRAME - length)
    sc.strobe_at(start + int(sc.rng.integers(64, length - 64)), tag="untagged")
    sc.model_to(sc.count)
    after = sc.tracker.ctx[link]
    wanted = min(15, before.slots + 1)

    # Run the same slot with tlast from the same context, which the rule says it must match
    data = sc.arrays()
    tagged = Tracker()
    tagged.settings[link] = sc.tracker.settings[link]
    tagged.ctx[link] = before.copy()
    tagged.state[link] = before.state
    tagged.live_slot(link, data["i8"][start:start + length], data["q8"][start:start + length],
                     int(data["times"][start]), marked=True)
    # The end mark keeps rate0 as every dump left out does, and the next taken dump forms it again
    differ = ["%s %d (with tlast %d)" % (name, getattr(after, name), getattr(tagged.ctx[link], name))
              for name in Context.FIELDS if name != "rate0" and getattr(after, name) != getattr(tagged.ctx[link], name)]
    if after.rate0 != tagged.ctx[link].rate0:
        sc.say("model: %s keeps rate0 %d, the slot with tlast writes %d" % (what, after.rate0, tagged.ctx[link].rate0))
    if sc.perturb == "untagged_count":
        wanted = before.slots
    closed = [dump for dump in sc.tracker.dumps if dump["link"] == link and dump["time"] > int(data["times"][start])
              and ((dump.get("terms") or {}).get("block") or (dump.get("end_mark") and dump.get("block")))]
    sc.say("model: %s, link %d, %d periods without tlast: indicator count %d to %d (the rule asks %d), %d block "
           "closed, integrator %+d, indicator %d" % (
               what, link, length // period, before.slots, after.slots, wanted, len(closed),
               signed32(after.pll_int - before.pll_int), signed32(after.freq)))
    print("model: %s: indicator count %d to %d, the specification asks %d" % (what, before.slots, after.slots,
                                                                            wanted))
    sc.sample_status([link], what)
    sc.commands.append("L %d %d %s" % (link, wanted - before.slots, what))
    if differ:
        sc.say("model: %s differs from the same slot with tlast in %s" % (what, ", ".join(differ)))
        print("model: %s differs from the same slot with tlast in %s" % (what, ", ".join(differ)))
    return not differ and after.slots == wanted


def tagged_slot(sc, link, what):
    sc.model_to(sc.count)
    before = sc.tracker.ctx[link].slots
    start = sc.slot(link, SLOT_LENGTH, sigma=NOISE_SIGMA)
    sc.idle(BLOCK_FRAME - SLOT_LENGTH)
    sc.strobe_at(start + int(sc.rng.integers(64, SLOT_LENGTH - 64)), tag="tagged")
    sc.model_to(sc.count)
    sc.say("model: %s, link %d, slot with tlast: indicator count %d to %d" % (what, link, before,
                                                                           sc.tracker.ctx[link].slots))
    sc.sample_status([link], what)
    sc.commands.append("L %d %d %s" % (link, min(15, before + 1) - before, what))


def test_untagged_block(sc, args):
    link = int(args.get("link", "1"))
    lengths = [int(word) for word in args.get("lengths", "4096,3072").split(",")]
    sc.say("one link at the reset settings, slots with tlast and slots of %s samples that end on a period "
           "boundary when tuser[3] falls; every slot closes its block and moves the indicator count by one" %
           ",".join(str(n) for n in lengths))
    sc.write(IRQ_ENABLE, 0x1FF)
    sc.signals[link] = TrackSignal(code_of(18), 1, code_phase=4321.7, fcw=0.00021, aid_ratio=AID_RATIO,
                                   amplitude=96.0, carrier_phase=0.4)
    commit_periods(sc, link, RESET_PERIODS)
    sc.acquire(link, step_fcw=SLOTTED_STEP)
    sc.sample_status([link], "after the handoff")
    faults = 0
    for number in range(2):
        tagged_slot(sc, link, "slot %d with tlast" % number)
    for number, length in enumerate(lengths):
        faults += not untagged_block(sc, link, length, "slot %d without tlast" % (number + 2))
    tagged_slot(sc, link, "slot %d with tlast" % (len(lengths) + 2))
    check_states(sc, [link], "end")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")
    if faults:
        raise SystemExit("model: %d slots without tlast do not close their block as the same slot with tlast does, "
                         "against the specification" % faults)


def untagged_link_change_round(sc, links, length, frame, filler):
    """One slot of each link back to back with tuser[3] high, each ended by the next link in tuser, then an
    untracked filler link for the rest of the frame; a strobe in each slot."""
    for link in links:
        start = sc.slot(link, length, last=False, sigma=NOISE_SIGMA)
        sc.strobe_at(start + int(sc.rng.integers(64, length - 64)), tag="untagged", required=False)
    sc.append(filler, frame - length * len(links), True, False)


def test_untagged_link_change(sc, args):
    links = [int(word) for word in args.get("link_list", "2,5").split(",")]
    filler = int(args.get("filler", "7"))
    length = int(args.get("slot", "4096"))
    bound = int(args.get("track_slots", "30"))
    hold = int(args.get("hold_slots", "2"))
    rounds = int(args.get("rounds", "40"))
    settings = Settings()
    period = max(1 << settings.t, 1 << settings.t_pull)
    sc.say("links %s in turn at -10 dB per sample, reset settings, slots of %d samples back to back with tuser[3] "
           "high, each ended on a period boundary by the next link in tuser (filler link %d untracked), one round "
           "in every %d samples; track within %d slots, held %d" % (
               links, length, filler, FRAME, bound, hold))
    if length % period or filler in links:
        raise SystemExit("slots of %d samples do not end on a period boundary, or the filler is tracked" % length)
    sc.write(IRQ_ENABLE, 0x1FF)
    slotted_signals(sc, links, 32.0, -10.0)
    for link in links:
        commit_periods(sc, link, RESET_PERIODS)
    hand_off_slotted(sc, links, 11)
    sc.settle_state = TRACK
    sc.phase_tolerance = 64 << 24
    sc.fcw_tolerance = 1 << 20
    sc.rate_tolerance = 1 << 16
    for number in range(1, rounds + 1):
        untagged_link_change_round(sc, links, length, FRAME, filler)
        sc.sample_status(links, "round %d" % number)
        if all(sc.track_decided(link, 0, bound, hold) for link in links):
            break
    closed = sum(1 for dump in sc.tracker.dumps if dump["lane"] == "live" and (
        (dump.get("terms") or {}).get("block") or (dump.get("end_mark") and dump.get("block"))))
    sc.say("model: %d blocks closed over %d rounds" % (closed, number))
    print("model: %d blocks closed over %d rounds of slots ended by a link change" % (closed, number))
    for link in links:
        sc.check_track(link, 0, bound, hold, "slots ended by a link change")
    check_states(sc, links, "end", require=TRACK)
    sc.read(IRQ_STATUS, 0, 1 << IRQ_LOST, "no lock lost")
    sc.read(TRK_DROPS, 0, MASK32, "TRK_DROPS")
    sc.read(TRK_TRACKED, sum(1 << link for link in links), 0xFF, "every link tracked")


# Signal lost in pull-in at the reset code lock thresholds

def test_pullin_loss(sc, args):
    loss_dumps = int(args["loss_dumps"])
    links = [int(word) for word in args.get("link_list", "0,1,2,3,4,5,6,7").split(",")]
    vanish = [int(word) for word in args.get("vanish", ",".join(str(link) for link in links[1:])).split(",")]
    after = int(args.get("vanish_after", "3"))
    periods = int(args.get("periods", "0x0002080A"), 0)
    snr_db = float(args.get("snr", "-10"))
    reset = Settings()
    period = 1 << Settings(periods).t_pull
    sc.say("%d links in turn at %g dB per sample on pull-in periods of %d samples, the other settings at reset; "
           "links %s lose their signal after %d slots in pull-in, and the code lock of each must fall within %d "
           "full dumps of noise" % (len(links), snr_db, period, vanish, after, loss_dumps))
    sc.write(IRQ_ENABLE, 0x1FF)
    for offset, value, name in ((TRK_CN0_THR, reset.cn0_word, "TRK_CN0_THR"),
                                (TRK_LOCK_COUNT, RESET_LOCK_COUNT, "TRK_LOCK_COUNT")):
        sc.read(trk_reg(vanish[0], offset), value, MASK32, "%s reset value of the model" % name)
    slotted_signals(sc, links, 32.0, snr_db)
    for link in links:
        sc.commit(link, periods=periods, gains=reset.gains, aid=int(round(AID_RATIO * 2 ** 32)),
                  pll_thr=reset.pll_thr, cn0_thr=reset.cn0_word, lock_count=RESET_LOCK_COUNT,
                  freq_thr=RESET_FREQ_THR)
    hand_off_slotted(sc, links, 11)
    sc.phase_tolerance = 64 << 24
    sc.fcw_tolerance = 1 << 20
    sc.rate_tolerance = 1 << 16
    # The link's own noise stays when its signal goes
    sigma = 32.0 / np.sqrt(10.0 ** (snr_db / 10.0)) / np.sqrt(2.0)

    # Slots of every link in turn with a strobe in each, the status read after each round with the signal
    per = FRAME // len(links)
    removal = {}
    rounds = after + (loss_dumps * period) // SLOT_LENGTH + 2
    for number in range(rounds):
        for link in links:
            gone = link in vanish and number >= after
            start = sc.slot(link, SLOT_LENGTH, "noise" if gone else "signal", sigma=sigma)
            if gone and link not in removal:
                removal[link] = start
            sc.idle(per - SLOT_LENGTH)
            sc.strobe_at(start + int(sc.rng.integers(64, per - 1200 - 64)), tag="pull-in loss")
        sc.model_to(sc.count)
        if number == after - 1:
            missed = [link for link in vanish if sc.state(link) != PULL]
            if missed:
                raise SystemExit("model: links %s not in pull-in when their signal goes" % missed)
        if number < after:
            check_states(sc, links, "round %d" % number)
        if number >= after and all(sc.state(link) == LOST for link in vanish):
            break
    sc.model_to(sc.count)
    times = sc.arrays()["times"]

    # Each lost link must read state 4 once its allowed dumps of noise have been taken
    allowed = loss_dumps - 1 if sc.perturb == "loss_dumps" else loss_dumps
    checks = []
    for link in vanish:
        since = int(times[removal[link]])
        full = [dump["time"] for dump in sc.tracker.dumps
                if dump["link"] == link and dump["lane"] == "live" and dump["full"] and dump["time"] > since]
        lost = [time for number, time in sc.tracker.lost if number == link and time > since]
        if lost:
            dumps = sum(1 for time in full if time <= lost[0])
            sc.say("model: link %d lost code lock at full noise dump %d, %d allowed" % (link, dumps, loss_dumps))
            print("model: link %d lost code lock at full noise dump %d, %d allowed" % (link, dumps, loss_dumps))
        else:
            # Keep the check, so that a model that holds lock makes the test fail in simulation
            print("model: link %d keeps code lock on noise (state %d); the check still expects it lost" % (
                link, sc.state(link)))
        bound = int(np.searchsorted(times, full[allowed - 1])) if len(full) >= allowed else sc.count - 1
        checks.append((min(bound + 400, sc.count - 1), link))
    sc.stream(background=True)
    for beat, link in sorted(checks):
        sc.wait_beat(beat)
        sc.read(trk_reg(link, TRK_STATUS), LOST, 7, "link %d lost within %d full dumps of noise" % (link, allowed))
    sc.join()
    sc.wait(3000)
    for link in links:
        sc.expect_status(link, "end")
    sc.read(IRQ_STATUS, 1 << IRQ_LOST, 1 << IRQ_LOST, "interrupt 4 lock lost")
    kept = sum(1 << link for link in links if link not in vanish)
    sc.read(TRK_TRACKED, kept, 0xFF, "only the links with a signal tracked")


TESTS = {
    "handoff_track": test_handoff_track,
    "exc_handoff": test_exc_handoff,
    "handoff_fold": test_handoff_fold,
    "fold_handoff_track": test_fold_handoff_track,
    "ranging": test_ranging,
    "doppler": test_doppler,
    "handoff_live": test_handoff_live,
    "slot_switch": test_slot_switch,
    "lock_loss": test_lock_loss,
    "data_flip": test_data_flip,
    "pullin_limit": test_pullin_limit,
    "job_during_handoff": test_job_during_handoff,
    "tracked_reject": test_tracked_reject,
    "reset_mid_track": test_reset_mid_track,
    "reset_one_edge": test_reset_one_edge,
    "slotted": test_slotted,
    "slotted_loss": test_slotted_loss,
    "pullin_steps": test_pullin_steps,
    "pass_beside_live": test_pass_beside_live,
    "generations": test_generations,
    "noise_loss": test_noise_loss,
    "false_lock": test_false_lock,
    "handoff_alias": test_handoff_alias,
    "no_pair": test_no_pair,
    "vanish_pullin": test_vanish_pullin,
    "untagged_block": test_untagged_block,
    "untagged_link_change": test_untagged_link_change,
    "pullin_loss": test_pullin_loss,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options, rest = parser.parse_known_args()
    args = parse_plusargs(rest)
    name = args.get("test", "handoff_track")
    if name not in TESTS:
        raise SystemExit("unknown test " + name)
    sc = Scenario(name, options.seed, args.get("perturb", ""))
    TESTS[name](sc, args)
    sc.finish(options.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
