#!/usr/bin/env python3
"""Write the command stream, captures and expectations of a tracker unit test"""
import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from xt_code import CodeConfig  # noqa: E402
from xt_ingress import requantize  # noqa: E402
from xt_trk_model import (GEN_MASK, HANDOFF, LOST, MASK32, PULL, RESET_CN0_THR, TRACK, Settings,  # noqa: E402
                          Tracker, Version, handoff_context, measurement, pass_log2)
from xt_trk_signal import TrackSignal, generate, noise_only  # noqa: E402

MASK48 = (1 << 48) - 1
REQUANT_SHIFT = 4
# Cycles by which a live dump has surely been written, counted from the beat after its last sample
WRITE_BOUND = 3000
# Slot-start pacing that the 58-entry sample FIFO covers (doc/units/xt_trk.rst, live lane)
START_BEATS = 64
START_GAP = 4

# Cycles after a strobe within which every link of it has been taken, without sink stalls
READ_BOUND = 1500
# Gen cycle count jumps at a wait for ho_done, whose length is unknown here
BARRIER = 1 << 22
# Code lock thresholds, pull-in and track, below the dip that the step from the 4-bit pass to 8-bit live
# samples causes
CN0_THR_HANDOFF = 0xFF00FF00
NOISE_CN0_THR = RESET_CN0_THR
# Status bits of the skipped count in {status, state}
SKIPPED_BITS = 0xFF << 22
GAINS = 0x01050202

CODES = {17: (3, 17), 18: (7, 18), 20: (3, 20)}


def code_of(degree, init=1):
    taps = sum(1 << (t - 1) for t in CODES[degree])
    return CodeConfig(taps, degree, init, (1 << degree) - 1)


def cfg_word(s):
    """Committed settings of one link as the 164-bit trk_cfg field, with the limits of the CSR applied."""
    return (s.t | (s.t_pull << 4) | (s.kd << 8) | (s.kp << 12) | (s.ki << 16) | (s.kf << 20) | (s.aid << 24)
            | (s.pll_thr << 56) | ((s.cn0_thr & 0xFFFF) << 72) | (s.lock_count << 88) | (s.min_shift << 96)
            | (((s.gains >> 28) & 15) << 100) | (s.ks << 104) | (s.freq_thr << 108) | (s.gain_run << 132)
            | (s.lose_run << 136) | (s.n_min << 140) | (s.n_floor << 144) | ((s.cn0_pull & 0xFFFF) << 148))


def status_word(ctx):
    """{status, state} of one link as link_status and link_state show it."""
    status = (ctx.carrier_lock | (ctx.code_lock << 1) | (ctx.coarse << 2) | ((ctx.cn0 & 0xFFFF) << 3)
              | (ctx.skipped << 19))
    return (status << 3) | ctx.state


def capture_words(qi, qq, log2n, log2k):
    """Capture words by 17-bit address in the capture layout."""
    n, k = 1 << log2n, 1 << log2k
    words = {}
    for s in range(4 * n * k):
        c = s // (2 * n * k)
        i = s % k
        m = (s % (2 * n * k)) // k
        address = ((1 << 16) if m >= n else 0) | (c * 0x1000 + i * (n // 4) + (m % n) // 4)
        byte = ((int(qq[s]) & 15) << 4) | (int(qi[s]) & 15)
        words[address] = words.get(address, 0) | (byte << (8 * (m % 4)))
    return words


class Case:
    """Command stream of one test with the tracker model run along it."""

    def __init__(self, name, seed, links=8):
        self.name = name
        self.links = links
        self.link_map = {link: link for link in range(8)} if links == 8 else {}
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.cycle = 0
        self.time = 5_000_000_000 + int(self.rng.integers(0, 1 << 20))
        self.prev = None
        self.settings = [Settings(gains=GAINS) for _ in range(8)]
        self.epochs = []
        self.new_epoch()
        self.signals = {}
        self.captures = []
        self.strobes = []
        self.stalls = []
        self.cycle_of_time = {}
        self.passes = 0
        self.expect_drops = 0
        self.expect_backward = 0
        self.expect_dumps = [0, 0]
        self.count_dumps = [True, True]
        self.status_mask = (1 << 30) - 1
        self.beats = 0
        if links == 8:
            for link in range(8):
                self.commit(link)
        else:
            # Give every link of the tracker its reset settings, the model's links are mapped as they come
            word = cfg_word(Settings(gains=GAINS))
            for link in range(links):
                self.lines.append("g %d %x %08x %08x" % (link, word >> 64, (word >> 32) & MASK32, word & MASK32))
                self.cycle += 1

    def phys(self, link):
        """Tracker link of a model link: the same at full size, else the next free one in order of use."""
        if link not in self.link_map:
            if len(self.link_map) >= self.links:
                raise SystemExit("%s: the test uses more than %d links" % (self.name, self.links))
            self.link_map[link] = len(self.link_map)
        return self.link_map[link]

    def check_link_order(self):
        """Strobe records come in link order, so the map must keep the order of the model's links."""
        used = sorted(self.link_map)
        if [self.link_map[link] for link in used] != sorted(self.link_map.values()):
            raise SystemExit("%s: the link map %s changes the link order" % (self.name, self.link_map))

    def say(self, text):
        print(text)
        self.lines.append("m " + text)

    def new_epoch(self):
        tracker = Tracker()
        tracker.settings = list(self.settings)
        self.epochs.append(tracker)
        self.versions_seen = [0] * 8

    @property
    def tracker(self):
        return self.epochs[-1]

    # Version timing in cycles

    def stamp(self, earliest, sure=None):
        """Give the versions written since the last call their cycle window."""
        for link in range(8):
            for version in self.tracker.versions[link][self.versions_seen[link]:]:
                if sure is None:
                    cycle = self.cycle_of_time[(version.dump_time - 1) & MASK48] + 1
                    version.earliest = cycle
                    version.dump_time = cycle
                else:
                    version.earliest = earliest
                    version.dump_time = sure - WRITE_BOUND
            self.versions_seen[link] = len(self.tracker.versions[link])

    # Settings

    def commit(self, link, **kw):
        kw.setdefault("gains", GAINS)
        settings = Settings(**kw)
        self.settings[link] = settings
        self.tracker.set_settings(link, settings)
        word = cfg_word(settings)
        self.lines.append("g %d %x %08x %08x" % (self.phys(link), word >> 64, (word >> 32) & MASK32,
                                                 word & MASK32))
        self.cycle += 1

    # Stream

    def beat(self, data, link, active, last, gap=0, strobes=()):
        first = active and (self.prev is None or not self.prev[0] or self.prev[1] != link or self.prev[2])
        number = self.phys(link) if active else link & (self.links - 1)
        flags = number | (int(active) << 3) | (int(first) << 4) | (int(active and last) << 5)
        marks = list(strobes) + [-1, -1]
        for offset in strobes:
            self.strobes.append({"epoch": len(self.epochs) - 1, "cycle": self.cycle + gap - offset,
                                 "time": self.time, "overlap": False})
        self.lines.append("b %x %04x %02x %012x %d %d" % (gap, data & 0xFFFF, flags, self.time, marks[0], marks[1]))
        self.cycle += gap
        self.cycle_of_time[self.time] = self.cycle
        self.cycle += 1
        self.time = (self.time + 1) & MASK48
        self.prev = (active, link, active and last)
        self.beats += 1

    def idle(self, count, strobe_at=None):
        """Idle beats, one per cycle; strobe_at puts a strobe in the cycle of that idle beat."""
        if strobe_at is not None:
            self.idle(strobe_at)
            self.beat(0, 0, False, False, strobes=(0,))
            self.idle(count - strobe_at - 1)
            return
        if count <= 0:
            return
        self.lines.append("i %x %012x" % (count, self.time))
        self.cycle += count
        self.time = (self.time + count) & MASK48
        self.prev = (False, 0, False)

    def wait(self, cycles):
        self.lines.append("c %x" % cycles)
        self.cycle += cycles

    def slot(self, link, count, kind="signal", last=True, gap_prob=1.0, strobes=None, stop_at=None, stall_at=None,
             serve=True, sigma=30.0, model_stop=None, model_stop_in=None, paced=None):
        """A slot of a link; strobes maps a beat index in the slot to strobe offsets before it.

        An armed stop arrives before the loop takes dump model_stop of the slot, or while it processes
        dump model_stop_in."""
        t0 = self.time
        if kind == "signal":
            _, i8, q8 = generate(self.signals[link], count, t0)
        else:
            i8, q8 = noise_only(count, sigma, int(self.rng.integers(1 << 30)))
        strobes = strobes or {}
        gaps = (self.rng.random(count) < gap_prob) * self.rng.integers(1, 4, count) if gap_prob else np.zeros(count,
                                                                                                              int)
        # Pace the first beats of a paced slot at one in five cycles, the rate the FIFO covers at a slot start
        if gap_prob or paced:
            gaps[:START_BEATS] = np.maximum(gaps[:START_BEATS], START_GAP)
        served = self.tracker.state[link] in (PULL, TRACK)
        if stop_at is not None and serve and served:
            model_stop = self.dump_at(link, i8, q8, t0, stop_at)
        for n in range(count):
            if stop_at is not None and n == stop_at:
                # A slot that started before the stop runs on, and its writes are dropped
                if serve and served:
                    self.lines.append("s %d" % self.phys(link))
                    self.cycle += 1
                else:
                    self.stop(link)
            if stall_at is not None and n == stall_at[0]:
                self.stall(stall_at[1])
            marks = strobes.get(n, ())
            gap = max(int(gaps[n]), max(marks, default=0))
            data = ((int(q8[n]) & 0xFF) << 8) | (int(i8[n]) & 0xFF)
            self.beat(data, link, True, last and n == count - 1, gap, marks)
        if serve:
            dumps = self.tracker.live_slot(link, i8, q8, t0, stop_at=model_stop, stop_in=model_stop_in,
                                           marked=last)
            self.expect_dumps[0] += len(dumps or [])
            self.answers(dumps or [], self.tracker.settings[link], None)
            self.stamp(None)
        return t0

    @staticmethod
    def answers(dumps, settings, t_pass):
        """Give every full dump of a run the loop processor's answer to it; the period of a live answer
        follows the state written, so it is left open for a dump whose write was not taken."""
        for dump in dumps:
            if not dump["full"]:
                continue
            terms = dump["terms"]
            if t_pass is not None:
                log2t = t_pass
            elif dump["written"]:
                log2t = settings.period_log2(dump["state_after"])
            else:
                log2t = None
            dump["answer"] = (terms["rate"], terms["fcw"] & MASK32, log2t, terms["step"] & 0xFFFF)

    def dump_at(self, link, i8, q8, t0, beat):
        """Index of the dump of a slot whose period holds a beat, from a trial run of the model."""
        trial = copy.deepcopy(self.tracker)
        end = 0
        for index, dump in enumerate(trial.live_slot(link, i8, q8, t0)):
            end += dump["count"]
            if beat < end:
                return index
        return None

    def arm_stop(self, link, lane, dump, delay):
        """Stop the link a number of cycles after the loop takes a dump of a lane, counted from now."""
        self.lines.append("a %d %d %d %d" % (self.phys(link), lane, dump, delay))

    def stop(self, link):
        self.lines.append("s %d" % self.phys(link))
        self.tracker.stop(link, self.time)
        self.stamp(self.cycle, self.cycle + 4)
        self.cycle += 1

    def stall(self, cycles):
        """Hold the record sink off for a number of cycles from now, alongside the stream."""
        self.lines.append("p %x" % cycles)
        self.stalls.append((self.cycle, cycles))

    # Handoff

    def handoff(self, link, log2n=10, log2k=0, phase_error=3, fcw_error=200, stop_after=None, wait=True,
                run=True, model_stop=None, model_stop_in=None):
        """Handoff command for a capture of the link's signal that ended just before now.

        stop_after stops the link that many cycles after the command, before the loop takes the first dump
        of the pass. An armed stop arrives before the loop takes dump model_stop of the pass, or while it
        processes dump model_stop_in."""
        sig = self.signals[link]
        code = sig.code
        count = 4 << (log2n + log2k)
        cap_time = (self.time - count - 40) & MASK48
        _, i8, q8 = generate(sig, count, cap_time)
        qi, _ = requantize(i8, REQUANT_SHIFT)
        qq, _ = requantize(q8, REQUANT_SHIFT)
        guess = int(round(sig.phase_at(cap_time) * 256)) + phase_error
        chips, frac = (guess // 256) % code.length, guess % 256
        fcw = (int(round(sig.fcw * 2 ** 32)) + fcw_error) & MASK32
        number = len(self.captures)
        words = capture_words(qi, qq, log2n, log2k)
        self.captures.append(words)
        cfg = code.bus()
        self.lines.append("h %d %d %d %d %x %x %08x %012x %05x %08x %08x" % (
            number, self.phys(link), log2n, log2k, chips, frac, fcw, cap_time, cfg >> 64, (cfg >> 32) & MASK32, cfg & MASK32))
        start = self.cycle
        self.cycle += 1
        self.passes += 1
        tracker = self.tracker
        before = len(tracker.versions[link])
        if not run:
            # A pass reset before its first dump writes only its start context
            ctx = handoff_context(code, log2k, chips, frac, fcw, cap_time, tracker.settings[link])
            previous = tracker.ctx[link]
            ctx.gen = ((previous.gen + 1) if previous is not None else 1) & GEN_MASK
            tracker.ctx[link] = ctx
            tracker.state[link] = HANDOFF
            tracker.versions[link].append(Version(tracker.order, cap_time, ctx.copy(), "handoff start"))
            tracker.order += 1
            self.stamp(start, start + 4)
        else:
            if stop_after is not None:
                model_stop = 0
            dumps = tracker.handoff(link, code, log2n, log2k, chips, frac, fcw, cap_time, qi, qq,
                                    stop_at=model_stop, stop_in=model_stop_in)
            self.expect_dumps[1] += len(dumps)
            self.answers(dumps, tracker.settings[link], pass_log2(log2n, log2k))
            self.stamp(start, start + 4)
            # Later versions of the pass come before ho_done
            for version in tracker.versions[link][before:]:
                version.earliest = start
            if stop_after is not None:
                self.wait(stop_after)
                self.lines.append("s %d" % self.phys(link))
                self.cycle += 1
        if wait:
            self.wait_done(count)
        return self.tracker.state[link]

    def wait_done(self, count):
        self.lines.append("d %x" % (count + 20000))
        self.cycle += BARRIER

    def reset(self, cycles):
        self.lines.append("r %x" % cycles)
        self.cycle += cycles + BARRIER
        self.prev = None
        self.new_epoch()

    # Output

    def expected_records(self):
        lines = []
        required = optional = overlaps = 0
        pending_free = False
        last_measured = {}
        for index, strobe in enumerate(self.strobes):
            tracker = self.epochs[strobe["epoch"]]
            previous = last_measured.get(strobe["epoch"])
            if previous is not None and strobe["cycle"] - previous["cycle"] < 40:
                if not previous["records"]:
                    raise SystemExit("strobe pair at time %d: the first strobe measures nothing" % strobe["time"])
                strobe["overlap"] = True
                overlaps += 1
                previous["free"] = True
                pending_free = True
                continue
            if previous is not None and strobe["cycle"] - previous["cycle"] < 600:
                raise SystemExit("strobes at cycles %d and %d too close" % (previous["cycle"], strobe["cycle"]))
            read = READ_BOUND + sum(length for begin, length in self.stalls
                                    if strobe["cycle"] <= begin < strobe["cycle"] + READ_BOUND + length)
            strobe["records"] = []
            strobe["free"] = False
            for link in range(8):
                base, later = tracker.candidates(link, strobe["cycle"], WRITE_BOUND, read)
                versions = ([base] if base is not None else []) + later
                absent = base is None or base.ctx.state not in (PULL, TRACK)
                alternatives = []
                for version in versions:
                    if version.ctx.state in (PULL, TRACK):
                        beats = measurement(version.ctx, self.phys(link), strobe["time"], False)
                        backward = int(signed48(version.ctx.time - strobe["time"]) > 0)
                        if (beats, backward) not in alternatives:
                            alternatives.append((beats, backward))
                    else:
                        absent = True
                if alternatives:
                    strobe["records"].append((link, int(absent), alternatives))
            if pending_free and strobe["records"]:
                strobe["first_free"] = True
                pending_free = False
            last_measured[strobe["epoch"]] = strobe
        for strobe in self.strobes:
            if strobe["overlap"]:
                continue
            for number, (link, absent, alternatives) in enumerate(strobe["records"]):
                free = strobe["free"] or (number == 0 and strobe.get("first_free", False))
                free = free and self.perturb != "overlap_flag"
                lines.append("x %d %012x %d %d %d\n" % (strobe["epoch"], strobe["time"], self.phys(link),
                                                        absent | (2 if free else 0), len(alternatives)))
                for beats, backward in alternatives:
                    beats = list(beats)
                    if self.perturb.startswith("record_"):
                        beat, bit = RECORD_FIELDS[self.perturb[7:]]
                        beats[beat] ^= 1 << bit
                    lines.append("%016x %016x %016x %016x %d\n" % (tuple(beats) + (backward,)))
                if absent:
                    optional += 1
                else:
                    required += 1
        return lines, required, optional, overlaps

    def finish(self, out):
        self.check_link_order()
        self.lines.append("e")
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "commands.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        for number, words in enumerate(self.captures):
            with open(os.path.join(out, "capture%d.hex" % number), "w") as handle:
                previous = None
                for address in sorted(words):
                    if previous is None or address != previous + 1:
                        handle.write("@%05x\n" % address)
                    handle.write("%08x\n" % words[address])
                    previous = address
        records, required, optional, overlaps = self.expected_records()
        lost = 0
        with open(os.path.join(out, "expected.txt"), "w") as handle:
            handle.write("".join(records))
            for epoch, tracker in enumerate(self.epochs):
                lost += len(tracker.lost)
                for link in range(self.links):
                    model = [logical for logical, mapped in self.link_map.items() if mapped == link]
                    values = [0]
                    for version in (tracker.versions[model[0]] if model else []):
                        word = status_word(version.ctx) & self.status_mask
                        if word != values[-1]:
                            values.append(word)
                    if self.perturb == "status" and len(values) > 1:
                        values[-1] ^= 1 << 3
                    handle.write("q %d %d %d %08x %s\n" % (epoch, link, len(values), self.status_mask,
                                                            " ".join("%08x" % v for v in values)))
            for tracker in self.epochs:
                for dump in tracker.dumps:
                    lane = int(dump["lane"] == "handoff")
                    if not self.count_dumps[lane]:
                        continue
                    fields = [lane, self.phys(dump["link"]), int(dump["full"]), int(dump["last"]),
                              int(dump["first"]), dump["gen"], dump["count"], dump["log2t"]]
                    if self.perturb == "dump":
                        fields[6] ^= 1
                    values = [dump["time"], dump["chip"], dump["frac"], dump["cphase"]]
                    values += [m & MASK32 for m in dump["means"]]
                    values += [dump["fcw_used"] & MASK32, dump["fcw_before"] & MASK32, dump["step"] & 0xFFFF]
                    handle.write("u %s %s\n" % (" ".join("%d" % f for f in fields), " ".join("%x" % v for v in values)))
                    if "answer" in dump:
                        rate, fcw, log2t, step = dump["answer"]
                        if self.perturb == "answer":
                            step ^= 1
                        handle.write("w %d %d %x %x %d %x\n" % (lane, self.phys(dump["link"]), rate, fcw,
                                                                -1 if log2t is None else log2t, step))
            dumps = [count if counted else -1 for count, counted in zip(self.expect_dumps, self.count_dumps)]
            counts = {"overlaps": overlaps, "lost": lost, "passes": self.passes, "drops": self.expect_drops,
                      "backward": self.expect_backward, "epochs": len(self.epochs), "live_dumps": dumps[0],
                      "pass_dumps": dumps[1]}
            if self.perturb in counts:
                counts[self.perturb] += 5 if self.perturb == "backward" else 1
            handle.write("n %(overlaps)d %(lost)d %(passes)d %(drops)d %(backward)d %(epochs)d %(live_dumps)d "
                         "%(pass_dumps)d\n" % counts)
        final = [self.tracker.state[link] for link in range(8)]
        print("%s: %d beats, %d strobes, %d overlapped, %d records required and %d optional, %d passes, "
              "%d lock losses, final states %s" % (self.name, self.beats, len(self.strobes), overlaps, required,
                                                   optional, self.passes, lost, final))


# Bits flipped in every expected record by +perturb=record_<field>, to show that the field is compared
RECORD_FIELDS = {"type": (0, 56), "link": (0, 53), "state": (0, 50), "overlap": (0, 49), "coarse": (0, 48),
                 "time": (0, 0), "chip": (1, 32), "frac": (1, 0), "cphase": (2, 32), "fcw": (2, 0), "rate": (3, 30),
                 "code_lock": (3, 17), "carrier_lock": (3, 16), "cn0": (3, 0)}


def signed48(value):
    value &= MASK48
    return value - (1 << 48) if value >> 47 else value


# Tests

def test_handoff(case, args):
    log2k = int(args.get("log2k", "0"))
    k = 1 << log2k
    case.say("handoff pass at K %d on a noise-free capture, then live slots with strobes" % k)
    case.signals[3] = TrackSignal(code_of(17), k, code_phase=31234.4, fcw=0.00031, amplitude=64.0,
                                  carrier_phase=1.1)
    case.commit(3, cn0_thr=CN0_THR_HANDOFF)
    case.idle(200)
    state = case.handoff(3, log2n=10, log2k=log2k)
    print("model: pass ends in state %d" % state)
    # Strobes on the coarse context before the first live slot
    case.idle(3000, strobe_at=100)
    case.idle(3000, strobe_at=2500)
    for r in range(10):
        length = 2048 + 512 * (r % 3) + 37 * r
        case.slot(3, length, strobes={700 + 11 * r: (0,), length - 3: (2,)})
        case.idle(200 + 2000 * (r % 2))
    case.idle(3500, strobe_at=3000)
    print("model: state %d after the live slots" % case.tracker.state[3])


def test_live_back_to_back(case, args):
    case.say("slots of two links back to back, ending by last mark, by the other link's first beat and by idle")
    for link, phase in ((1, 1000.5), (6, 70000.25)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase, fcw=0.0001 * (link - 3), amplitude=64.0,
                                         carrier_phase=link)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(200)
    order = [1, 6, 1, 6, 6, 1, 6, 1, 1, 6, 1, 6]
    for number, link in enumerate(order):
        length = 1024 * (1 + number % 3) + (0 if number % 2 else 300 + 17 * number)
        strobes = {length // 2: (1,)} if number % 3 == 0 else {}
        case.slot(link, length, last=(number % 4 != 1), strobes=strobes)
    case.idle(4000, strobe_at=3500)


def test_slot_end_mid_period(case, args):
    case.say("short dumps: slots ending inside a period, shorter than a period, and exactly on one")
    case.signals[2] = TrackSignal(code_of(18, 5), 1, code_phase=4321.1, fcw=-0.0004, amplitude=64.0, carrier_phase=2.5)
    case.commit(2, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(2)
    case.idle(3000)
    for number, length in enumerate((1500, 700, 2048, 1, 3000, 1023, 1025, 2500, 4096, 333)):
        marks = {length // 3: (1,)} if length > 300 else {}
        case.slot(2, length, last=(number % 2 == 0), strobes=marks)
        case.idle(2600, strobe_at=2100)


def test_slot_end_link_change(case, args):
    case.say("slots of whole periods without a last mark, ended by the other link's first beat or by idle")
    for link, phase in ((3, 5555.5), (5, 44444.25)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase, fcw=0.00015 * (link - 4),
                                         amplitude=64.0, carrier_phase=0.7 * link)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(2000)
    order = [3, 5, 3, 5, 5, 3, 5, 3, 3, 5]
    for number, link in enumerate(order):
        # Three or four periods of 1,024 samples, so each slot has pairs
        length = 1024 * (3 + number % 2)
        strobes = {length // 2: (1,)} if number % 3 == 1 else {}
        case.slot(link, length, last=False, strobes=strobes)
        if number % 4 == 3:
            case.idle(1500, strobe_at=1000)
    case.idle(3000, strobe_at=2500)
    marks = [dump for dump in case.tracker.dumps if dump.get("end_mark")]
    closed = sum(1 for dump in marks if dump["block"])
    print("model: %d slots, %d end marks, %d of them close a block" % (len(order), len(marks), closed))
    if len(marks) != len(order) or closed != len(order):
        raise SystemExit("model: not every slot end closes a block")


def test_strobe_overlap(case, args):
    case.say("two strobes a few cycles apart: the second is counted and flags the next record")
    for link, phase in ((0, 555.5), (5, 12345.75)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase, fcw=0.00025, amplitude=64.0)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(2000)
    for r in range(4):
        link = (0, 5)[r % 2]
        marks = {1000: (6, 3)} if r < 3 else {1000: (4, 0)}
        case.slot(link, 3000, strobes=marks)
        case.idle(3000, strobe_at=2500)


def test_strobe_around_slot_end(case, args):
    case.say("strobes in the cycles around slot ends; a stalled sink makes later links read the newer context")
    for link, phase in ((1, 2222.2), (2, 3333.3), (6, 4444.4)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase + 10000 * link, fcw=0.0002,
                                         amplitude=64.0, carrier_phase=0.5 * link)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(2000)
    for r in range(8):
        # Slot length a whole number of periods, so its last dump is full and changes the rate
        offset = r - 4
        length = 3072
        if offset < 0:
            # The stall keeps the records of links 1 and 2 waiting, so link 6 is taken after its last dump
            case.slot(6, length, strobes={length + offset: (1,)}, stall_at=(length + offset, 1200))
            case.idle(3400)
        else:
            case.slot(6, length)
            case.idle(3400, strobe_at=offset)
    case.expect_backward = 1


def test_fifo_overflow(case, args):
    case.say("one beat per cycle with back-to-back slot starts of tracked links: the FIFO overflows")
    # Every drop restarts a slot, so the lane closes more dumps than the model's slots give, and more of
    # them are left out and counted
    case.count_dumps[0] = False
    case.status_mask &= ~SKIPPED_BITS
    for link, phase in ((3, 1111.1), (4, 2222.2)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase + 30000 * link, fcw=-0.0001,
                                         amplitude=64.0)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(1000)
    # One served slot of each link first, so that coarse is clear before the overflow
    for link in (3, 4):
        case.slot(link, 2048)
        case.idle(3000)
    # Slots shorter than a period give short dumps only, which keep the context on its trajectory
    # whatever the drops cut out
    for number in range(60):
        link = (3, 4)[number % 2]
        case.slot(link, 90 + 7 * (number % 9), last=(number % 5 != 2), gap_prob=0.0,
                  strobes={40: (0,)} if number in (20, 45) else None)
    case.idle(3000, strobe_at=2500)
    case.slot(3, 2048, strobes={1000: (1,)})
    case.idle(3000, strobe_at=2500)
    case.expect_drops = -1


def test_stop(case, args):
    case.say("stop in the middle of a live slot and in the middle of a handoff pass")
    for link, phase in ((2, 777.7), (7, 8888.8)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase, fcw=0.0002, amplitude=64.0)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(3000)
    case.slot(2, 2048)
    case.slot(7, 3000)
    case.idle(3200)
    case.say("stop link 7 mid-slot")
    case.slot(7, 2500, stop_at=600, strobes={300: (1,), 1200: (1,)})
    case.idle(3000, strobe_at=2000)
    case.slot(7, 1500)
    case.slot(2, 2048)
    case.idle(3000, strobe_at=2500)
    case.say("stop link 5 mid-pass, before its first dump")
    case.signals[5] = TrackSignal(code_of(17), 1, code_phase=5555.5, fcw=0.0001, amplitude=64.0)
    case.commit(5, cn0_thr=CN0_THR_HANDOFF)
    case.handoff(5, stop_after=200)
    case.idle(3000, strobe_at=2000)
    case.slot(5, 2048)
    case.slot(2, 2048)
    case.idle(3000, strobe_at=2500)
    case.say("the stopped link handed off again")
    case.handoff(7)
    case.idle(3000)
    case.slot(7, 2048)
    case.idle(3000, strobe_at=2500)


def test_reset_mid_track(case, args):
    case.say("reset in the middle of a live slot, then a handoff command in the first cycle after it")
    case.signals[4] = TrackSignal(code_of(17), 1, code_phase=9999.9, fcw=0.0002, amplitude=64.0)
    case.commit(4, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(4)
    case.idle(3000)
    case.slot(4, 3000)
    case.idle(3000, strobe_at=2000)
    case.slot(4, 500, last=False, serve=False)
    case.reset(5)
    case.handoff(4, wait=False, run=False)
    case.say("reset in the middle of that pass, then a strobe in the first cycle after it")
    case.wait(150)
    case.reset(3)
    case.passes -= 1
    case.idle(1, strobe_at=0)
    case.idle(3000)
    case.handoff(4)
    case.idle(3000)
    case.slot(4, 3000, strobes={1500: (1,)})
    case.idle(3000, strobe_at=2500)


def test_reset_one_edge(case, args):
    case.say("reset of one edge two cycles after the handoff write")
    case.signals[4] = TrackSignal(code_of(17), 1, code_phase=6543.2, fcw=0.00018, amplitude=64.0, carrier_phase=0.9)
    case.commit(4, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    # One cycle between the write and the reset lets the testbench see state 1
    case.handoff(4, wait=False, run=False)
    case.wait(1)
    case.reset(1)
    case.passes -= 1
    case.say("reset of one edge two cycles after a stop that follows the pass's second write")
    case.handoff(4, wait=False, run=False)
    case.wait(40)
    case.stop(4)
    case.wait(1)
    case.reset(1)
    case.passes -= 1
    case.say("reset of one edge after the live writes of a tracked link")
    case.handoff(4)
    case.idle(3000)
    case.slot(4, 3000, strobes={1500: (1,)})
    case.idle(3000, strobe_at=2000)
    case.reset(1)
    case.say("the link handed off again and tracked")
    case.idle(100)
    case.handoff(4)
    case.idle(3000)
    case.slot(4, 3000, strobes={1500: (1,)})
    case.idle(3000, strobe_at=2500)


def test_lock_loss(case, args):
    case.say("signal replaced by noise: track, then pull-in, then lost")
    case.signals[6] = TrackSignal(code_of(17), 1, code_phase=64000.3, fcw=0.0001, amplitude=64.0)
    case.commit(6, cn0_thr=CN0_THR_HANDOFF, pll_thr=0x1000)
    case.idle(100)
    case.handoff(6)
    case.idle(3000)
    for r in range(10):
        case.slot(6, 5000, strobes={2500: (1,)})
        case.idle(16)
    if case.tracker.state[6] != TRACK:
        raise SystemExit("model: link 6 not in track before the noise (state %d)" % case.tracker.state[6])
    # At the reset code lock threshold and count, and a carrier threshold of 1/16 cycle, the carrier
    # lock falls before the code lock
    case.commit(6, cn0_thr=NOISE_CN0_THR, pll_thr=0x0400, lock_count=8)
    first = len(case.tracker.versions[6])
    for r in range(10):
        case.slot(6, 5000, kind="noise", strobes={2500: (1,)})
        case.idle(16)
    seen = [state for state in (v.ctx.state for v in case.tracker.versions[6][first:])]
    seen = [state for n, state in enumerate(seen) if n == 0 or state != seen[n - 1]]
    print("model: states written in the noise slots %s" % seen)
    if seen != [TRACK, PULL, LOST]:
        raise SystemExit("model: no track, pull-in, lost sequence")
    case.idle(3000, strobe_at=2500)


def test_stop_generation(case, args):
    case.say("stops during a pass, between live dumps and while the loop processes a dump")
    for link, phase in ((1, 4321.5), (5, 23456.25)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase, fcw=0.00015, amplitude=64.0,
                                         carrier_phase=0.3 * link)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(1)
    case.idle(2000)
    case.slot(1, 3072)
    case.idle(2000, strobe_at=1500)

    # At N = 4,096 a pass period of 1,024 samples outlasts the loop's work on a dump, so a stop 600 cycles
    # after dump 6 is taken falls between the write of dump 6 and dump 7
    case.say("stop link 5 in period 7 of its pass")
    case.arm_stop(5, 1, 6, 600)
    state = case.handoff(5, log2n=12, model_stop=7)
    expect_off(case, 5, state)
    case.slot(1, 2048, strobes={1000: (1,)})
    case.idle(2000)
    case.say("stop link 5 while the loop processes dump 9 of a new pass")
    case.arm_stop(5, 1, 9, 1)
    state = case.handoff(5, log2n=12, model_stop_in=9)
    expect_off(case, 5, state)
    case.say("a stop of link 5 while it is off keeps its generation, which its next pass shows in every dump")
    case.stop(5)
    case.idle(200)
    case.say("link 5 handed off again and tracked")
    case.handoff(5)
    case.idle(2000)
    case.slot(5, 3072, strobes={1500: (1,)})
    case.idle(2000, strobe_at=1500)

    # A live period of 1,024 beats at two to four cycles a beat leaves about 3,000 cycles between dumps
    case.say("stop link 1 between dumps 1 and 2 of a live slot")
    case.arm_stop(1, 0, 1, 1000)
    case.slot(1, 4096, model_stop=2)
    expect_off(case, 1, case.tracker.state[1])
    case.idle(2000, strobe_at=1500)
    case.say("link 1 handed off again, then stopped while the loop processes dump 2 of a live slot")
    case.handoff(1)
    case.idle(2000)
    case.arm_stop(1, 0, 2, 1)
    case.slot(1, 4096, model_stop_in=2)
    expect_off(case, 1, case.tracker.state[1])
    case.idle(2000, strobe_at=1500)
    case.say("link 1 handed off a third time and tracked alongside link 5")
    case.handoff(1)
    case.idle(2000)
    for r in range(3):
        case.slot(1, 3072, strobes={1500: (1,)})
        case.slot(5, 3072, strobes={1500: (1,)})
    case.idle(3000, strobe_at=2500)
    print("model: final states %d and %d, %d lock losses" % (case.tracker.state[1], case.tracker.state[5],
                                                            len(case.tracker.lost)))


def expect_off(case, link, state):
    if state != 0 or case.tracker.lost:
        raise SystemExit("model: link %d in state %d after its stop, %d lock losses" % (link, state,
                                                                                       len(case.tracker.lost)))


def test_pass_during_live(case, args):
    case.say("handoff pass at N K = 16,384 while the live lane streams another link")
    case.signals[2] = TrackSignal(code_of(18, 3), 1, code_phase=77777.7, fcw=-0.00021, amplitude=64.0,
                                  carrier_phase=0.7)
    case.signals[6] = TrackSignal(code_of(20, 11), 4, code_phase=123456.6, fcw=0.00012, amplitude=64.0,
                                  carrier_phase=2.1)
    for link in (2, 6):
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(2)
    case.idle(2000)
    case.slot(2, 3072)
    case.idle(1000)
    # No strobe while the pass runs: the pass's writes have no cycle window here
    case.handoff(6, log2n=12, log2k=2, wait=False)
    for r in range(9):
        case.slot(2, 2500 + 300 * (r % 3), last=(r % 4 != 3))
        case.idle(200)
    case.wait_done(4 << 14)
    case.idle(2000, strobe_at=1000)
    for r in range(3):
        case.slot(6, 4096, strobes={2000: (1,)})
        case.slot(2, 3072, strobes={1500: (1,)})
    case.idle(3000, strobe_at=2500)
    print("model: states %d and %d after the pass and live slots" % (case.tracker.state[2], case.tracker.state[6]))


def test_pull_short(case, args):
    case.say("pass and pull-in on periods of 256 samples")
    case.signals[4] = TrackSignal(code_of(20, 9), 1, code_phase=3333.3, fcw=0.00022, amplitude=64.0,
                                  carrier_phase=0.9)
    case.commit(4, periods=0x0002080A, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(4)
    case.idle(2000)
    # After the paced start a beat in every cycle: the answer to each dump must come within one period
    # of 256 cycles, or the lane holds and the FIFO fills
    case.say("slots at a beat per cycle after the first 64 beats")
    for r in range(2):
        case.slot(4, 3000, gap_prob=0.0, paced=True)
        case.idle(1500)
    fast = sum(1 for d in case.tracker.dumps if d["lane"] == "live" and d["log2t"] == 8)
    case.idle(2500, strobe_at=2000)
    case.say("paced slots")
    for r in range(10):
        length = 1536 + 256 * (r % 4) + 13 * r
        case.slot(4, length, strobes={length // 2: (1,)})
        case.idle(1500)
    case.idle(2500, strobe_at=2000)
    periods = [d["log2t"] for d in case.tracker.dumps if d["lane"] == "live"]
    print("model: state %d after the live slots, %d of %d live periods of 256 samples, %d at a beat per cycle"
          % (case.tracker.state[4], periods.count(8), len(periods), fast))
    if fast == 0:
        raise SystemExit("model: no period of 256 samples at a beat per cycle")


def test_short_left_out(case, args):
    case.say("slots whose last dump is below the minimum length: left out and counted in skipped")
    case.signals[3] = TrackSignal(code_of(17), 1, code_phase=9876.5, fcw=0.00018, amplitude=64.0,
                                  carrier_phase=1.7)
    case.commit(3, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(3)
    case.idle(2000)
    # Last dumps of 100, 300, 255, 256 and 40 samples against a quarter of 1,024
    for number, tail in enumerate((100, 300, 255, 256, 40)):
        length = 2048 + tail
        case.slot(3, length, strobes={1000: (1,)} if number % 2 else None)
        case.idle(1500)
    case.say("min_shift 0 leaves out every short dump, min_shift 3 those below an eighth")
    case.commit(3, periods=0x00000A0A, cn0_thr=CN0_THR_HANDOFF)
    case.slot(3, 2048 + 900)
    case.idle(1500)
    case.commit(3, periods=0x00030A0A, cn0_thr=CN0_THR_HANDOFF)
    case.slot(3, 2048 + 120)
    case.idle(1500)
    case.slot(3, 2048 + 130)
    case.idle(1500, strobe_at=1000)
    skipped = case.tracker.ctx[3].skipped
    print("model: skipped count %d before the stop" % skipped)
    if skipped == 0:
        raise SystemExit("model: no dump left out")
    case.say("stop, then a new handoff clears the count")
    case.stop(3)
    case.idle(500)
    case.handoff(3)
    case.idle(2000)
    case.slot(3, 2048 + 50, strobes={1500: (1,)})
    case.idle(2500, strobe_at=2000)
    print("model: skipped count %d after the new handoff and a slot" % case.tracker.ctx[3].skipped)


def test_strobe_races(case, args):
    case.say("strobes around slot starts, and stops between a strobe's scan and its context read")
    for link, phase in ((1, 1212.1), (4, 4545.4), (7, 7878.7)):
        case.signals[link] = TrackSignal(code_of(17), 1, code_phase=phase + 20000 * link, fcw=0.0001 * link,
                                         amplitude=64.0, carrier_phase=0.4 * link)
        case.commit(link, cn0_thr=CN0_THR_HANDOFF)
        case.idle(100)
        case.handoff(link)
    case.idle(2000)
    # Slot starts beat every five cycles, so these strobes fall from four cycles before the first beat to
    # ten cycles after it, where the live lane reads the context and propagates ahead of the strobe
    for link in (1, 4, 7):
        for beat in range(3):
            for offset in range(5):
                case.slot(link, 1200, strobes={beat: (offset,)})
                case.idle(400)
    case.idle(2000, strobe_at=1000)
    # With links 4 and 7 served, a strobe scans link 4 five cycles after it, and with link 7 alone, link 7
    # eight cycles after it. A stop in the cycles around the scan lets the context read find the link off.
    case.say("stop link 4, then link 7, in the cycles after a strobe")
    case.stop(1)
    for link, delays in ((4, range(2, 9)), (7, range(5, 12))):
        for delay in delays:
            case.idle(1, strobe_at=0)
            case.wait(delay)
            case.stop(link)
            case.idle(1500)
            case.handoff(link)
            case.idle(1000)
        case.stop(4)
    case.handoff(4)
    case.idle(2000, strobe_at=1000)
    for link in (4, 7):
        case.slot(link, 2048, strobes={1000: (1,)})
    case.idle(3000, strobe_at=2500)


def test_handoff_noise(case, args):
    case.say("handoff pass on a capture that holds no signal")
    case.signals[5] = TrackSignal(code_of(17), 1, code_phase=52000.6, fcw=0.0002, amplitude=0.3, noise=True,
                                  snr_db=-40.0, seed=int(case.rng.integers(1 << 30)))
    # Raise the code lock threshold to 0, because the pass correlates 4-bit samples and its noise reads
    # about -20 to -90, above the reset threshold of -96
    case.commit(5, cn0_thr=0x0000)
    case.idle(200)
    state = case.handoff(5)
    print("model: pass ends in state %d with %d lock losses" % (state, len(case.tracker.lost)))
    if state != LOST or len(case.tracker.lost) != 1:
        raise SystemExit("model: the pass on noise did not end in state %d with one lock loss" % LOST)
    # The live lane serves no lost link
    case.slot(5, 3000, kind="noise", strobes={1500: (1,)})
    case.idle(3000, strobe_at=2500)


def test_no_pair(case, args):
    case.say("slots of fewer than two full dumps: the first dump answers with a phase step that reaches the "
             "written carrier phase, and no block closes")
    case.signals[2] = TrackSignal(code_of(18, 7), 1, code_phase=8765.4, fcw=0.00017, amplitude=64.0,
                                  carrier_phase=0.6)
    case.commit(2, cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(2)
    case.idle(2000)
    for r in range(4):
        case.slot(2, 3072 + 200 * r, strobes={1500: (1,)})
        case.idle(3000)
    for number, length in enumerate((1724, 1124, 1024, 2000, 1300, 2048, 1700, 1030)):
        before = case.tracker.ctx[2].copy()
        case.slot(2, length, strobes={length // 2: (1,)})
        case.idle(2500, strobe_at=2000)
        after = case.tracker.ctx[2]
        pair = length >= 2048
        if (after.slots != before.slots) != pair or (not pair and after.carrier_count != before.carrier_count):
            raise SystemExit("model: slot of %d samples moved the indicator count from %d to %d" % (
                length, before.slots, after.slots))
    steps = [d["terms"]["step"] for d in case.tracker.dumps if d["lane"] == "live" and d["first"] and d["terms"]]
    print("model: state %d, first-dump steps %s" % (case.tracker.state[2], steps[-8:]))


def test_long_slot(case, args):
    case.say("one live slot of 400,000 samples on 4,096-sample pull-in periods: blocks of 16 pairs, carrier lock "
             "and the change to 1,024-sample periods within the slot, and its last dump left out")
    case.signals[1] = TrackSignal(code_of(17), 1, code_phase=3000.6, fcw=0.0002, amplitude=96.0, carrier_phase=1.3)
    case.commit(1, periods=0x0C0A, gains=0x02050202, lock_count=0x1102, freq_thr=0xF2007482,
                cn0_thr=CN0_THR_HANDOFF)
    case.idle(100)
    case.handoff(1, fcw_error=60000)
    case.idle(2000)
    case.slot(1, 400000, gap_prob=0.0, paced=True, strobes={200000: (1,), 399000: (1,)})
    case.idle(3000, strobe_at=2500)
    dumps = [d for d in case.tracker.dumps if d["lane"] == "live"]
    blocks = sum(1 for d in dumps if (d["terms"] or {}).get("block"))
    print("model: state %d, %d dumps, %d blocks, last dump of %d samples %s, skipped %d" % (
        case.tracker.state[1], len(dumps), blocks, dumps[-1]["count"],
        "left out" if dumps[-1]["terms"] is None else "taken", case.tracker.ctx[1].skipped))


TESTS = {
    "handoff": test_handoff,
    "long_slot": test_long_slot,
    "no_pair": test_no_pair,
    "live_back_to_back": test_live_back_to_back,
    "slot_end_mid_period": test_slot_end_mid_period,
    "slot_end_link_change": test_slot_end_link_change,
    "strobe_overlap": test_strobe_overlap,
    "strobe_around_slot_end": test_strobe_around_slot_end,
    "fifo_overflow": test_fifo_overflow,
    "stop": test_stop,
    "reset_mid_track": test_reset_mid_track,
    "reset_one_edge": test_reset_one_edge,
    "lock_loss": test_lock_loss,
    "stop_generation": test_stop_generation,
    "pass_during_live": test_pass_during_live,
    "pull_short": test_pull_short,
    "short_left_out": test_short_left_out,
    "strobe_races": test_strobe_races,
    "handoff_noise": test_handoff_noise,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options, rest = parser.parse_known_args()
    args = {}
    for word in rest:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            args[key] = value
    name = args.get("test", "handoff")
    if name not in TESTS:
        raise SystemExit("unknown test " + name)
    case = Case(name, options.seed, int(args.get("links", "8")))
    case.perturb = args.get("perturb", "")
    TESTS[name](case, args)
    case.finish(options.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
