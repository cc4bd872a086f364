#!/usr/bin/env python3
"""Bit-exact transaction-level model of the tracker"""
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from xt_code import CodeConfig, code_signs  # noqa: E402
from xt_model import wipe_cos_sin  # noqa: E402

MASK16 = (1 << 16) - 1
MASK24 = (1 << 24) - 1
MASK32 = (1 << 32) - 1
MASK34 = (1 << 34) - 1
MASK36 = (1 << 36) - 1
MASK48 = (1 << 48) - 1
ONE = 1 << 32

CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)

OFF, HANDOFF, PULL, TRACK, LOST = 0, 1, 2, 3, 4
GEN_MASK = 15
RECORD_TYPE = 0x54

# Reset values of TRK_PERIODS, TRK_GAINS, TRK_PLL_THR, TRK_CN0_THR, TRK_LOCK_COUNT and TRK_FREQ_THR
RESET_PERIODS = 0x00020A0A
RESET_GAINS = 0x12340202
RESET_PLL_THR = 0x1000
RESET_CN0_THR = 0xFFA8FFA0
RESET_LOCK_COUNT = 0x3308
RESET_FREQ_THR = 0xF6007482

# floor(2^32 / c) for the pair counts and indicator gains of 2 to 16
RECIP = [0, 0] + [(1 << 32) // c for c in range(2, 17)]
# A block of a live slot closes after this many pairs
BLOCK_PAIRS = 16


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Settings

class Settings:
    """Committed tracking settings of one link, decoded from the register words."""

    def __init__(self, periods=RESET_PERIODS, gains=RESET_GAINS, aid=0, pll_thr=RESET_PLL_THR,
                 cn0_thr=RESET_CN0_THR, lock_count=RESET_LOCK_COUNT, freq_thr=RESET_FREQ_THR):
        self.periods = periods
        self.gains = gains
        self.t = max(10, periods & 15)
        self.t_pull = max(8, (periods >> 8) & 15)
        self.min_shift = (periods >> 16) & 15
        self.kd = gains & 15
        self.kp = (gains >> 8) & 15
        self.ki = (gains >> 16) & 15
        self.kf = (gains >> 24) & 15
        # A live gain of 0 gives the live lane the pass gain
        self.kf_live = (gains >> 28) & 15 or self.kf
        # Floor of the slot-rate gain, which halves from 1 in every gated slot
        self.ks = (gains >> 20) & 15
        self.aid = aid & MASK32
        self.pll_thr = pll_thr & MASK16
        # Code lock thresholds: [15:0] on the tracking period, [31:16] in the pass and in pull-in
        self.cn0_word = cn0_thr & MASK32
        self.cn0_thr = signed(cn0_thr, 16)
        self.cn0_pull = signed(cn0_thr >> 16, 16)
        self.lock_count = max(1, lock_count & 0xFF)
        self.gain_run = max(1, (lock_count >> 8) & 15)
        self.lose_run = max(1, (lock_count >> 12) & 15)
        self.freq_thr = freq_thr & MASK24
        self.n_min = (freq_thr >> 24) & 15
        self.n_floor = max(1, (freq_thr >> 28) & 15)

    def period_log2(self, state, t_pass=None):
        if state == HANDOFF and t_pass is not None:
            return t_pass
        return self.t if state == TRACK else self.t_pull

    def code_threshold(self, state):
        """Code lock threshold of a full dump taken in a state: the pull-in one in the pass and in pull-in."""
        return self.cn0_thr if state == TRACK else self.cn0_pull

    def __repr__(self):
        return ("Settings(t=%d, t_pull=%d, min_shift=%d, kd=%d, kp=%d, ki=%d, kf=%d, kf_live=%d, ks=%d, aid=%d, "
                "pll_thr=%d, cn0_thr=%d/%d, count=%d, runs=%d/%d, freq_thr=%d, n_min=%d, n_floor=%d)" % (
                    self.t, self.t_pull, self.min_shift, self.kd, self.kp, self.ki, self.kf, self.kf_live,
                    self.ks, self.aid, self.pll_thr, self.cn0_pull, self.cn0_thr, self.lock_count, self.gain_run,
                    self.lose_run, self.freq_thr, self.n_min, self.n_floor))


# Context

class Context:
    """Context of one link; every field is an integer as stored."""

    FIELDS = ("chip", "frac", "rate0", "cphase", "time", "pll_int", "freq", "slots", "gate", "sched", "angle",
              "angle_valid", "sig", "dev", "sig_valid", "cn0", "carrier_lock", "carrier_count", "code_lock",
              "code_count", "coarse", "state", "log2k", "gen", "skipped")

    def __init__(self, code, log2k=0, **fields):
        self.code = code
        for name in self.FIELDS:
            setattr(self, name, 0)
        self.log2k = log2k
        for name, value in fields.items():
            setattr(self, name, value)

    def copy(self):
        return copy.copy(self)

    def phase(self):
        """Code phase as chips times 2^32."""
        return self.chip * ONE + self.frac

    def __repr__(self):
        return "Context(%s)" % ", ".join("%s=%d" % (name, getattr(self, name)) for name in self.FIELDS)


def nominal_rate(log2k):
    return ONE >> log2k


def aid_term(fcw, aid):
    return (signed(fcw, 32) * aid) >> 32


def steady_rate(pll_int, log2k, aid):
    """Carrier-aided code rate of pll_int without the DLL term."""
    return (nominal_rate(log2k) + aid_term(pll_int, aid)) & MASK34


def pass_log2(log2n, log2k):
    """Period of a handoff pass: NK/4 samples, 8*(P+1) dumps over the capture (16 at P = 1)."""
    return log2n + log2k - 2


def pass_length(log2n, log2k, log2p=0):
    """Samples of a handoff pass: the whole capture, 2*(P+1)*N*K (4*N*K at P = 1)."""
    return (2 * ((1 << log2p) + 1)) << (log2n + log2k)


def handoff_context(code, log2k, chips, frac256, fcw, cap_time, settings):
    """Context of a handoff pass from the acquisition result."""
    fcw &= MASK32
    rate = steady_rate(fcw, log2k, settings.aid)
    return Context(code, log2k, chip=chips % code.length, frac=(frac256 & 0xFF) << 24, rate0=rate, cphase=0,
                   time=cap_time & MASK48, pll_int=fcw, freq=0, slots=0, gate=0, sched=0, angle=0, angle_valid=0, sig=0,
                   dev=0,
                   sig_valid=0, cn0=0, carrier_lock=0, carrier_count=0, code_lock=1, code_count=0, coarse=1,
                   state=HANDOFF)


# Propagation

def propagate(ctx, target):
    """Move a context to sample time target, forward or backward, on its steady rates."""
    d = signed((target - ctx.time) & MASK48, 48)
    total = ctx.chip * ONE + ctx.frac + ctx.rate0 * d
    out = ctx.copy()
    out.chip = (total >> 32) % ctx.code.length
    out.frac = total & MASK32
    out.cphase = (ctx.cphase + signed(ctx.pll_int, 32) * d) & MASK32
    out.time = target & MASK48
    return out


# Replica and rotation

def replica_weight(frac, log2k):
    """Weight of the next chip, 12 fraction bits, for fractions frac (array)."""
    frac = np.asarray(frac, dtype=np.int64)
    u = frac + (ONE >> log2k) - ONE
    w = np.right_shift(np.left_shift(np.maximum(u, 0), log2k), 20)
    return np.where(u <= 0, 0, np.minimum(4096, w))


def replica(signs, chip, frac, log2k):
    """Weighted replica at code phases (chip, frac); signs holds a(n) as +1/-1."""
    chip = np.asarray(chip, dtype=np.int64)
    w = replica_weight(frac, log2k)
    following = np.where(chip + 1 >= len(signs), 0, chip + 1)
    return signs[chip] * (4096 - w) + signs[following] * w


def rotate(xi, xq, theta):
    """Rotate samples by -theta with the wipe sine table; returns 16-bit (yi, yq)."""
    cos, sin = wipe_cos_sin(theta)
    xi = np.asarray(xi, dtype=np.int64)
    xq = np.asarray(xq, dtype=np.int64)
    vi = xi * cos + xq * sin
    vq = xq * cos - xi * sin
    return (vi + 128) >> 8, (vq + 128) >> 8


# Lane

def lane_phases(start, rate, count, length):
    """Phases start + n*rate for n = 0 .. count-1 as (chip, frac) arrays; start is chips times 2^32."""
    total = start + np.arange(count, dtype=np.int64) * np.int64(rate)
    return np.mod(total >> 32, length), total & MASK32


def wrap_phase(value, length):
    return ((value >> 32) % length) * ONE + (value & MASK32)


def run_period(signs, length, log2k, xi, xq, p_prev, p_first, theta_first, rate, fcw):
    """Accumulate one period (or the samples that remain of it).

    p_prev is the phase of the sample before the first (late replica of the
    first sample) and p_first the phase of the first sample. The phase of the
    sample after the last one is P(last) + rate, so the early replica of the
    last sample is that phase. Returns the six sums, the phase of the last
    sample, and the phases of the sample after the last one.
    """
    count = len(xi)
    chips, fracs = lane_phases(p_first, rate, count + 1, length)
    prev_chip, prev_frac = (p_prev >> 32) % length, p_prev & MASK32
    all_chips = np.concatenate([[prev_chip], chips])
    all_fracs = np.concatenate([[prev_frac], fracs])
    rep = replica(signs, all_chips, all_fracs, log2k)
    late, prompt, early = rep[0:count], rep[1:count + 1], rep[2:count + 2]
    theta = (theta_first + np.arange(count + 1, dtype=np.int64) * np.int64(fcw & MASK32)) & MASK32
    yi, yq = rotate(xi, xq, theta[:count])
    sums = (int(np.dot(yi, early)), int(np.dot(yq, early)), int(np.dot(yi, prompt)), int(np.dot(yq, prompt)),
            int(np.dot(yi, late)), int(np.dot(yq, late)))
    last = wrap_phase(p_first + (count - 1) * rate, length)
    after = wrap_phase(p_first + count * rate, length)
    return sums, last, after, int(theta[count])


def means(sums, log2t):
    """Means of a full dump: (sum + 2^(t-1)) >>> t."""
    return tuple(signed((s + (1 << (log2t - 1))) >> log2t, 32) for s in sums)


# Loop processor

def cordic(x, y):
    """Vectoring CORDIC: angle (cycles times 2^16) and magnitude of (x, y)."""
    x = signed(x, 32)
    y = signed(y, 32)
    if x < 0:
        x, y, z = -x, -y, 32768
    else:
        z = 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLES[i]
    assert -(1 << 34) <= x < (1 << 34) and -(1 << 34) <= y < (1 << 34)
    return z & MASK16, x


def fold(v):
    return ((v + 16384) % 32768) - 16384


def common_shift(values):
    """Smallest right shift that brings every value into 16 signed bits."""
    shift = 0
    while any(not -(1 << 15) <= (v >> shift) < (1 << 15) for v in values):
        shift += 1
    return shift


def code_error(means):
    """Early-minus-late difference projected on the prompt, 15-bit quotient toward zero."""
    shift = common_shift(means)
    ei, eq, pi, pq, li, lq = (m >> shift for m in means)
    num = (ei - li) * pi + (eq - lq) * pq
    den = (ei + pi + li) * pi + (eq + pq + lq) * pq
    if den <= 0:
        return 0
    q = min(32767, (abs(num) << 15) // den)
    return q if num >= 0 else -q


def lg(v):
    """16 times the position of the leading one plus the four bits below it."""
    if v <= 1:
        return 0
    p = v.bit_length() - 1
    below = ((v << 4) >> p) & 15
    return 16 * p + below


def nearest_log2(v):
    """Exponent of the power of two nearest to v: the leading one, plus one when the bit below it is set."""
    return (lg(v) + 8) >> 4


def update_lock(lock, count, agree_locked, limit):
    """One lock detector step: (lock, count, flipped)."""
    if agree_locked == bool(lock):
        return lock, 0, False
    count += 1
    if count >= limit:
        return 1 - lock, 0, True
    return lock, count, False


def left_out(count, log2t, min_shift):
    """A dump of fewer than 2^(t - min_shift) samples stays out of the filters and detectors."""
    return (count >> max(0, log2t - min_shift)) == 0


def discriminators(ctx, dump):
    """Angle, magnitude and error terms of a dump that the loops take."""
    a, mp = cordic(dump["means"][2], dump["means"][3])
    # Pair two full dumps of one run, whatever the state, adding back the phase step applied between them
    fll = ctx.angle_valid == 1 and not dump["first"] and dump["full"]
    dphi = fold(a - ctx.angle + dump["step"]) if fll else 0
    q = code_error(dump["means"])
    return {"a": a, "mp": mp, "dphi": dphi, "fll": fll, "q": q}


def frequency_error(dphi, log2t, fcw_before, fcw_used, pll_int):
    """Frequency error of the integrator from one pair of dumps, cycles per sample times 2^32.

    The Costas angle moves by the true frequency minus the words the lane ran
    on, from the middle of one period to the middle of the next; adding back
    half of each word's excess over the integrator leaves the error of the
    integrator itself.
    """
    words = signed(fcw_before, 32) + signed(fcw_used, 32) - 2 * signed(pll_int, 32)
    return ((dphi << 16) >> log2t) + (words >> 1)


def scale(value, count):
    """value / count for a count of 1 to 16, as the high word of the product with floor(2^32 / count)."""
    value = signed(value, 32)
    return value if count <= 1 else (value * RECIP[count]) >> 32


# A slot's first dump feeds the PLL integrator only with a phase error below 3/16 cycle
GATE_PHI = 12288
# A live slot is settled from this dump on, later by the gap shift of its first dump
SETTLE_ANSWERS = 2
# Indicator schedule count at which it stops
SLOTS_MAX = 15


class LiveBlock:
    """Loop processor registers of the live lane's running block: the sum and count of its pairs, the
    phase step not yet applied by the lane, and the phase error that opens the block."""

    def __init__(self):
        self.total = 0
        self.pairs = 0
        self.pending = 0
        self.phase = 0


def block_update(out, block, settings, terms):
    """Close a block of a live slot: indicator, gate, FLL and carrier lock, once per block with a pair."""
    pll_before = signed(out.pll_int, 32)
    freq = signed(out.freq, 32)
    measured = scale(block.total, block.pairs)
    slots = min(SLOTS_MAX, out.slots + 1)
    freq = signed(freq + scale(measured - freq, min(slots, settings.n_floor)), 32)

    # Gate with hysteresis, shut until the indicator has enough slots
    magnitude = abs(freq)
    if slots < settings.n_min:
        gate = 0
    elif out.gate:
        gate = int(magnitude < settings.freq_thr)
    else:
        gate = int(magnitude < (settings.freq_thr >> 1))
    # Shutting the gate restarts the schedule and the indicator, which lags the error that shut it
    shut = out.gate and not gate
    if shut:
        out.sched = 0

    # Step the FLL once per block outside the gate
    pll_int = pll_before
    if not gate:
        pll_int = signed(pll_int + (measured >> settings.kf_live), 32)
    out.pll_int = pll_int & MASK32
    out.freq = (freq - (pll_int - pll_before)) & MASK32
    out.slots = 0 if shut else slots
    out.gate = gate

    # Decide carrier lock on the block
    agrees = bool(gate) and abs(block.phase) < settings.pll_thr
    limit = settings.lose_run if out.carrier_lock else settings.gain_run
    out.carrier_lock, out.carrier_count, _ = update_lock(out.carrier_lock, out.carrier_count, agrees, limit)
    terms.update({"block": True, "measured": measured, "agrees": agrees, "pairs": block.pairs,
                  "fll_step": pll_int - pll_before})
    block.total = 0
    block.pairs = 0


def loop(ctx, dump, settings, block=None):
    """Loop processor answer to a dump; returns (new context, lost, terms or None for a dump left out).

    block holds the live lane's block registers, which the first dump of every live slot clears.
    """
    out = ctx.copy()
    live = dump["lane"] == "live"
    if live and dump["first"]:
        block.__init__()
    if live:
        block.pending = signed(block.pending - dump["step"], 16)
    out.chip, out.frac, out.time = dump["chip"], dump["frac"], dump["time"]
    t = dump["log2t"]
    count = dump["count"]
    if left_out(count, t, settings.min_shift):
        # An end mark without samples only closes the block
        if count:
            out.angle_valid = 0
            out.skipped = min(255, ctx.skipped + 1)
        # A left-out slot end still closes the block
        if live and dump["last"] and block.pairs:
            block_update(out, block, settings, {})
            out = follow_locks(ctx, out, False)
        out.cphase = (dump["cphase"] + ((block.pending if live else 0) << 16)) & MASK32
        return out, False, None

    # Weight of the dump and gap of a slot's first dump
    w = t - nearest_log2(count)
    elapsed = (dump["time"] - ctx.time) & MASK48
    d = discriminators(ctx, dump)
    dphi, q = d["dphi"], d["q"]
    mp = d["mp"]
    # Refer the phase error to the phase step that the lane has not applied yet
    phi = fold(d["a"] - (block.pending if live else 0))
    gap = max(0, nearest_log2(elapsed) - t) if dump["first"] else 0
    first = live and dump["first"]
    # A gap makes the first dump the slot-rate measurement, inside the gate and within 3/16 cycle
    slot_rate = first and gap > 0
    if not live:
        take = True
    elif first:
        take = gap == 0 or (bool(ctx.gate) and abs(phi) < GATE_PHI)
    else:
        take = dump["settled"]

    # Frequency measurement: the pass moves the indicator per pair, a live slot sums its pairs
    pll_old = signed(ctx.pll_int, 32)
    freq = signed(ctx.freq, 32)
    meas = 0
    if d["fll"]:
        meas = frequency_error(dphi, t, dump["fcw_before"], dump["fcw_used"], pll_old)
        if live:
            block.total = signed(block.total + meas, 32)
            block.pairs += 1
        else:
            freq = signed(freq + ((meas - freq) >> settings.kf), 32)

    # Filters
    dll = (q << 17) >> (t + settings.kd + w)
    pll_int = pll_old
    if take:
        shift = t + w + gap + ctx.sched if slot_rate else t + settings.ki + w
        pll_int = signed(pll_int + ((phi << 16) >> shift), 32)
    if slot_rate and take:
        out.sched = min(settings.ks, ctx.sched + 1)
    # A carried phase past 3/16 cycle inside the gate means an indicator near the threshold that misjudges
    # the integrator, so the gate closes and the FLL takes over
    if slot_rate and ctx.gate and not take:
        out.gate = 0
        out.sched = 0
        out.slots = 0
    if not live and d["fll"]:
        pll_int = signed(pll_int + (meas >> settings.kf), 32)
    # The first dump of a live slot answers with a phase step instead of a proportional term
    if first:
        step = phi
        fcw = pll_int
        block.pending = phi
        block.phase = phi
    else:
        step = 0
        fcw = signed(pll_int + ((phi << 16) >> (t + settings.kp + w)), 32)
    out.pll_int = pll_int & MASK32
    out.freq = (freq - (pll_int - pll_old)) & MASK32
    out.angle = d["a"]
    out.angle_valid = 1

    # Lock detectors
    # Restart the C/N0 filters on the first live dump after a handoff: its samples have another scale
    restart = not ctx.sig_valid or (live and ctx.coarse)
    # A short dump's magnitude is off by up to 1.5 times, so only full dumps reach the C/N0 estimate
    if dump["full"]:
        if restart:
            out.sig = mp & MASK36
            out.dev = 0
            out.sig_valid = 1
        elif dump["first"]:
            # The correlation's level moves across a slot gap with the code's fractional delay, so a slot's
            # first dump sets the level and only the dumps within a slot measure the deviation
            out.sig = mp & MASK36
        else:
            out.sig = (ctx.sig + ((mp - ctx.sig) >> 3)) & MASK36
            out.dev = (ctx.dev + ((abs(mp - ctx.sig) - ctx.dev) >> 3)) & MASK36
        out.cn0 = signed(2 * lg(out.sig) - 2 * lg(out.dev) - 16 * t, 16)
        out.code_lock, out.code_count, _ = update_lock(ctx.code_lock, ctx.code_count,
                                                       out.cn0 >= settings.code_threshold(ctx.state),
                                                       settings.lock_count)
    terms = {"block": False}
    # Close the block at the slot end or at its sixteenth pair, and open the next one at this dump
    if live and (dump["last"] or block.pairs == BLOCK_PAIRS) and block.pairs:
        block_update(out, block, settings, terms)
        block.phase = phi
    fell = ctx.code_lock == 1 and out.code_lock == 0
    out = follow_locks(ctx, out, fell)
    lost = fell and ctx.state != HANDOFF

    # Answer with the steady rate of the final integrator
    fcw = signed(signed(out.pll_int, 32) - pll_int + fcw, 32)
    rate = (nominal_rate(ctx.log2k) + aid_term(fcw, settings.aid) + dll) & MASK34
    out.rate0 = steady_rate(signed(out.pll_int, 32), ctx.log2k, settings.aid)
    out.cphase = (dump["cphase"] + ((block.pending if live else 0) << 16)) & MASK32
    terms.update({"a": d["a"], "mp": mp, "phi": phi, "dphi": dphi, "fll": d["fll"], "q": q, "dll": dll,
                  "fell": fell, "restart": restart, "weight": w, "gap": gap, "take": take, "elapsed": elapsed,
                  "meas": meas, "slot_rate": slot_rate, "fcw": fcw, "rate": rate, "step": step,
                  "int_step": pll_int - pll_old})
    return out, lost, terms


def follow_locks(ctx, out, fell):
    """Move the state after the lock detectors; a pass keeps state 1."""
    if ctx.state != HANDOFF:
        if fell:
            out.state = LOST
        elif ctx.state == PULL and out.carrier_lock:
            out.state = TRACK
        elif ctx.state == TRACK and not out.carrier_lock:
            out.state = PULL
    return out


# Measurement record

def measurement(ctx, link, strobe_time, overlap=False):
    """Four 64-bit beats of the measurement record of a context version at a strobe time."""
    m = propagate(ctx, strobe_time)
    beat0 = (RECORD_TYPE << 56) | ((link & 7) << 53) | ((m.state & 7) << 50) | (int(overlap) << 49) \
        | ((m.coarse & 1) << 48) | (strobe_time & MASK48)
    beat1 = ((m.chip & 0x1FFFFFF) << 32) | m.frac
    beat2 = (m.cphase << 32) | (m.pll_int & MASK32)
    beat3 = ((m.rate0 & MASK34) << 30) | ((m.code_lock & 1) << 17) | ((m.carrier_lock & 1) << 16) | (m.cn0 & MASK16)
    return [beat0, beat1, beat2, beat3]


# Tracker

class Version:
    """One written context of a link.

    dump_time is the sample time by which the write has surely happened and
    earliest the sample time before which it cannot have happened; both are
    the time after the dump's last sample for a live dump.
    """

    def __init__(self, order, dump_time, ctx, source, earliest=None):
        self.order = order
        self.dump_time = dump_time
        self.ctx = ctx
        self.source = source
        self.earliest = dump_time if earliest is None else earliest


class Tracker:
    """Tracker state over a sample timeline: contexts, versions, dumps and lock-lost events."""

    def __init__(self, settings=None):
        self.settings = [settings or Settings() for _ in range(8)]
        self.ctx = [None] * 8
        self.state = [OFF] * 8
        self.versions = [[] for _ in range(8)]
        self.dumps = []
        self.lost = []
        self.log2n = [10] * 8
        self.trace = []
        self.order = 0
        self.block = LiveBlock()

    def set_settings(self, link, settings):
        self.settings[link] = settings

    def stop(self, link, time):
        """Stop command; time is the sample time of the next beat. A stop of a tracked or lost link advances gen."""
        tracked = self.state[link] != OFF
        self.state[link] = OFF
        if self.ctx[link] is not None:
            self.ctx[link] = self.ctx[link].copy()
            self.ctx[link].state = OFF
            if tracked:
                self.ctx[link].gen = (self.ctx[link].gen + 1) & GEN_MASK
            self.versions[link].append(Version(self.order, time, self.ctx[link].copy(), "stop"))
            self.order += 1

    def _write(self, link, ctx, dump_time, source):
        # Discard a write of another generation or for a link that is off or lost
        stored = self.ctx[link]
        if self.state[link] in (OFF, LOST) or stored is None or stored.gen != ctx.gen:
            return False
        self.ctx[link] = ctx
        self.state[link] = ctx.state
        self.versions[link].append(Version(self.order, dump_time, ctx.copy(), source))
        self.order += 1
        return True

    def _run(self, link, xi, xq, t0, live, stop_at=None, stop_in=None, marked=True, ended=True):
        """Run one slot or pass from the context of the link; returns the list of dumps.

        A stop command arrives before the loop processor takes dump stop_at, which then reads the stopped
        context, or while it processes dump stop_in, whose write is then dropped. A slot whose last beat
        carries no last mark (marked false) and that ends on a period boundary hands its last full dump
        without the last flag, because the lane closes that period before it sees the end. When the lane
        sees the end (ended), it hands an end mark: that dump again, with no samples, the last flag and no
        step, which closes the open block.
        """
        settings = self.settings[link]
        ctx = self.ctx[link]
        code = ctx.code
        gen = ctx.gen
        signs = code_signs(code).astype(np.int64)
        length = code.length
        log2k = ctx.log2k
        start = propagate(ctx, t0 - 1)
        rate, fcw = start.rate0, start.pll_int
        p_prev = start.phase()
        p_first = wrap_phase(p_prev + rate, length)
        theta = (start.cphase + fcw) & MASK32
        t_pass = None if live else pass_log2(self.log2n[link], log2k)
        log2t_start = settings.period_log2(ctx.state, t_pass)
        answers = {}
        fcw_before = fcw
        settle_from = None
        dumps = []
        position = 0
        period = 0
        total = len(xi)
        while position < total or (live and ended and dumps and not dumps[-1]["last"]):
            if position == total:
                self._end_mark(link, dumps, settings, gen)
                break
            step = 0
            if period >= 2 and (period - 2) in answers:
                rate, fcw, log2t, step = answers[period - 2]
                theta = (theta + (step << 16)) & MASK32
            else:
                log2t = log2t_start
            size = 1 << log2t
            count = min(size, total - position)
            sums, last, after, theta_after = run_period(signs, length, log2k, xi[position:position + count],
                                                        xq[position:position + count], p_prev, p_first, theta,
                                                        rate, fcw)
            full = count == size
            final = position + count == total
            dump = {"link": link, "lane": "live" if live else "handoff", "full": full,
                    "last": final and (marked or not full),
                    "first": period == 0, "settled": settle_from is not None and period >= settle_from,
                    "gen": gen, "count": count, "log2t": log2t, "sums": sums,
                    "means": means(sums, log2t), "chip": (after >> 32) % length, "frac": after & MASK32,
                    "cphase": theta_after, "time": (t0 + position + count) & MASK48, "rate_used": rate,
                    "fcw_used": fcw, "fcw_before": fcw_before, "step": step}
            if stop_at is not None and period == stop_at:
                self.stop(link, dump["time"])
            current = self.ctx[link]
            new, lost, terms = loop(current, dump, settings, self.block if live else None)
            if stop_in is not None and period == stop_in:
                self.stop(link, dump["time"])
            new.gen = gen
            dump["terms"] = terms
            if live and period == 0 and terms is not None and terms["gap"] == 0:
                # Settle a slot without a gap once its first answer has taken effect; after a gap the
                # in-slot integrator terms would carry their noise over the next gap
                settle_from = SETTLE_ANSWERS
            if full:
                # A pass keeps its own period even after a stop
                period_next = t_pass if not live else settings.period_log2(new.state)
                answers[period] = (terms["rate"], terms["fcw"], period_next, terms["step"])
            if live:
                new.coarse = 0
            elif final:
                if not new.code_lock:
                    new.state = LOST
                    lost = True
                else:
                    # Earn carrier lock again in the live slots, across their gaps
                    new.state = PULL
                    new.carrier_lock = 0
                    new.carrier_count = 0
            written = self._write(link, new, dump["time"], dump["lane"])
            if written and lost:
                self.lost.append((link, dump["time"]))
            dump["written"] = written
            dump["state_after"] = self.state[link]
            dumps.append(dump)
            self.dumps.append(dump)
            p_prev, p_first, theta = last, after, theta_after
            fcw_before = fcw
            position += count
            period += 1
        return dumps

    def _end_mark(self, link, dumps, settings, gen):
        """Hand the end mark of a live slot that ended on a period boundary without a last mark."""
        dump = dict(dumps[-1])
        dump.update({"full": False, "last": True, "first": False, "settled": False, "count": 0, "step": 0,
                     "end_mark": True, "block": self.block.pairs > 0})
        new, _, _ = loop(self.ctx[link], dump, settings, self.block)
        new.gen = gen
        new.coarse = 0
        dump["terms"] = None
        dump["written"] = self._write(link, new, dump["time"], dump["lane"])
        dump["state_after"] = self.state[link]
        dumps.append(dump)
        self.dumps.append(dump)

    def handoff(self, link, code, log2n, log2k, chips, frac256, fcw, cap_time, qi, qq, stop_at=None, stop_in=None,
                log2p=0):
        """Handoff pass over the 2*(P+1)*N*K capture samples (4-bit components) in time order from the capture
        start, on the pass period N*K/4 whatever the fold factor P = 2^log2p."""
        count = pass_length(log2n, log2k, log2p)
        if len(qi) < count or len(qq) < count:
            raise ValueError("handoff pass of %d samples from a capture of %d" % (count, min(len(qi), len(qq))))
        ctx = handoff_context(code, log2k, chips, frac256, fcw, cap_time, self.settings[link])
        ctx.gen = ((self.ctx[link].gen + 1) if self.ctx[link] is not None else 1) & GEN_MASK
        self.ctx[link] = ctx
        self.state[link] = HANDOFF
        self.log2n[link] = log2n
        self.versions[link].append(Version(self.order, cap_time, ctx.copy(), "handoff start"))
        self.order += 1
        qi = np.asarray(qi[:count], dtype=np.int64)
        qq = np.asarray(qq[:count], dtype=np.int64)
        return self._run(link, qi, qq, cap_time, live=False, stop_at=stop_at, stop_in=stop_in)

    def live_slot(self, link, xi, xq, t0, stop_at=None, stop_in=None, marked=True, ended=True):
        """A live slot of a link from sample time t0; served only in states 2 and 3. marked tells whether its
        last beat carries the last mark, and ended whether a later beat or marker shows its end."""
        if self.state[link] not in (PULL, TRACK):
            return None
        return self._run(link, np.asarray(xi, dtype=np.int64), np.asarray(xq, dtype=np.int64), t0, live=True,
                         stop_at=stop_at, stop_in=stop_in, marked=marked, ended=ended)

    def run_stream(self, beats, start=0, stop=None):
        """Serve every slot of a beat stream (arrays i8, q8, link, active, last, time) from index start."""
        active = np.asarray(beats["active"], dtype=bool)
        links = np.asarray(beats["link"])
        lasts = np.asarray(beats["last"], dtype=bool)
        times = np.asarray(beats["time"], dtype=np.int64)
        end = len(active) if stop is None else stop
        index = start
        served = []
        while index < end:
            if not active[index]:
                index += 1
                continue
            link = int(links[index])
            finish = index + 1
            while finish < end and not lasts[finish - 1] and active[finish] and links[finish] == link:
                finish += 1
            dumps = self.live_slot(link, beats["i8"][index:finish], beats["q8"][index:finish], int(times[index]),
                                   marked=bool(lasts[finish - 1]), ended=finish < len(active))
            served.append((link, int(times[index]), finish - index, dumps is not None))
            index = finish
        return served

    def candidates(self, link, strobe_time, before, after):
        """Context versions a strobe may read, in writing order: the last one surely written by
        strobe_time - before (None when there is none), and every later one that may have been
        written by strobe_time + after."""
        base = None
        later = []
        for version in self.versions[link]:
            if version.dump_time <= strobe_time - before:
                base = version
                later = []
            elif version.earliest <= strobe_time + after:
                later.append(version)
        return base, later


# Self-test

SELFTEST_GAINS = Settings().gains
# The worst delays of the ranging sweep at each K are among these
SELFTEST_FRACTIONS = (0.0, 1 / 256, 37 / 256, 0.25, 126 / 256, 127 / 256, 0.5, 191 / 256, 193 / 256, 255 / 256)
# Noise-free ranging to 1/256 chip holds from 96 LSB up: at 64 LSB a sample that straddles a chip edge rounds
# to the same 8-bit value for every delay within 1/256 chip of half a chip
SELFTEST_AMPLITUDE = 96.0


def ranging_run(log2k, fraction, index, slots=12, amplitude=SELFTEST_AMPLITUDE, carrier=1.0 / 8192):
    """Noise-free ranging of one fractional delay in both models; returns the errors in 1/256 chip."""
    from xt_trk_float import FloatLink, FloatTracker, phase_error
    from xt_trk_signal import TrackSignal, generate

    code = CodeConfig()
    k = 1 << log2k
    sig = TrackSignal(code, k, code_phase=20000 + 1000 * index + fraction, fcw=carrier, amplitude=amplitude,
                      carrier_phase=0.3 + index)
    settings = Settings(gains=SELFTEST_GAINS)
    tracker = Tracker(settings)
    reference = FloatTracker(kd=settings.kd, kp=settings.kp, ki=settings.ki, kf=settings.kf)

    # Start three steps of 1/256 chip off, as after an acquisition
    start = 4096
    guess = int(round(sig.phase_at(start) * 256)) + 3
    fcw = int(round(carrier * 2 ** 32)) & MASK32
    ctx = handoff_context(code, log2k, guess // 256, guess % 256, fcw, start, settings)
    ctx.state = PULL
    tracker.ctx[0] = ctx
    tracker.state[0] = PULL
    reference.links[0] = FloatLink(code, k, guess / 256.0, carrier, start)
    slot = 8192
    exact, floating = [], []
    for s in range(slots):
        t0 = start + s * slot
        x, i8, q8 = generate(sig, slot, t0)
        dumps = tracker.live_slot(0, i8, q8, t0)
        float_dumps = reference.slot(0, x, t0)
        # Settling rule: the second half of the slots
        if s < slots // 2:
            continue
        for dump, float_dump in zip(dumps, float_dumps):
            truth = sig.phase_at(dump["time"])
            estimate = dump["chip"] + dump["frac"] / 2.0 ** 32
            exact.append(256 * phase_error(estimate, truth, code.length))
            floating.append(256 * phase_error(float_dump["phase"], truth, code.length))
    return exact, floating, tracker.state[0]


def _selftest():
    print("noise-free ranging, %g LSB, carrier 1/8192 cycle per sample, zero code Doppler, gains 0x%08x" % (
        SELFTEST_AMPLITUDE, SELFTEST_GAINS))
    print("settling rule: dumps of slots 6 to 11 (49,152 samples after the start)")
    failures = 0
    for log2k in (0, 1, 2):
        worst = worst_float = 0.0
        for index, fraction in enumerate(SELFTEST_FRACTIONS):
            exact, floating, state = ranging_run(log2k, fraction, index)
            error = max(abs(e) for e in exact)
            float_error = max(abs(e) for e in floating)
            worst = max(worst, error)
            worst_float = max(worst_float, float_error)
            ok = error <= 1.0 and state == TRACK
            failures += not ok
            print("K %d fraction %3d/256: worst %.3f/256 chip (float model %.3f), state %d%s" % (
                1 << log2k, round(fraction * 256), error, float_error, state, "" if ok else "  FAIL"))
        print("K %d: worst %.3f/256 chip, float model %.3f/256 chip" % (1 << log2k, worst, worst_float))
    print("self-test: %d of %d delays outside 1/256 chip or not locked" % (failures, 3 * len(SELFTEST_FRACTIONS)))
    return failures


if __name__ == "__main__":
    sys.exit(1 if _selftest() else 0)
