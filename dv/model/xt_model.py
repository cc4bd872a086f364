"""Bit-exact transaction-level model of the acquisition path"""
import inspect

import numpy as np

from xt_code import CodeConfig, code_chips, fold_replica
from xt_ingress import requantize

MASK32 = (1 << 32) - 1

# Wipe sine table: T[n] = floor(32767 sin(2 pi (n + 0.5) / 1024) + 0.5)
WIPE_TABLE = np.floor(32767 * np.sin(2 * np.pi * (np.arange(256) + 0.5) / 1024) + 0.5).astype(np.int64)


def _twiddles():
    g = np.arange(8192)
    wr = np.round(32767 * np.cos(2 * np.pi * g / 16384)).astype(np.int64)
    wi = -np.round(32767 * np.sin(2 * np.pi * g / 16384)).astype(np.int64)
    wr[0], wi[0] = 32768, 0
    wr[4096], wi[4096] = 0, -32768
    return wr, wi


FFT_WR, FFT_WI = _twiddles()


def rnd(v, a):
    """floor(v / 2^a + 1/2) for a > 0, v for a = 0; v and a may be arrays."""
    v = np.asarray(v, dtype=np.int64)
    a = np.asarray(a, dtype=np.int64)
    half = np.where(a > 0, np.left_shift(np.int64(1), np.maximum(a - 1, 0)), 0)
    return np.where(a > 0, np.right_shift(v + half, a), v)


def signed8(v):
    v = int(v) & 0xFF
    return v - 256 if v >= 128 else v


# Wipe

def wipe_cos_sin(phase):
    """Rotator cosine and sine for 32-bit NCO phases."""
    p = (np.asarray(phase, dtype=np.uint64) >> np.uint64(22)).astype(np.int64)
    q = p >> 8
    n = p & 255
    t_n = WIPE_TABLE[n]
    t_m = WIPE_TABLE[255 - n]
    cos = np.select([q == 0, q == 1, q == 2, q == 3], [t_m, -t_n, -t_m, t_n])
    sin = np.select([q == 0, q == 1, q == 2, q == 3], [t_n, t_m, -t_n, -t_m])
    return cos, sin


def wipe_samples(qi, qq, fcw, index):
    """Rotate 4-bit capture samples at capture indices; returns 16-bit (I, Q), value data * 2^-11."""
    index = np.asarray(index, dtype=np.uint64)
    phase = (index * np.uint64(fcw & MASK32)) & np.uint64(MASK32)
    cos, sin = wipe_cos_sin(phase)
    qi = np.asarray(qi, dtype=np.int64)
    qq = np.asarray(qq, dtype=np.int64)
    yi = qi * cos + qq * sin
    yq = qq * cos - qi * sin
    return (yi + 8) >> 4, (yq + 8) >> 4


def wipe_block(qi, qq, fcw, n, k, c, i, window=0, p=1):
    """X frame input of window w of channel c, phase i: 2N points in natural order, exponent -11.

    The frame reads positions w*N .. w*N + 2N - 1, and the carrier phase of
    each sample is fcw times its capture time, so it runs on from the capture
    start across windows and channels.
    """
    m = window * n + np.arange(2 * n)
    s = (c * (p + 1) * n + m) * k + i
    di, dq = wipe_samples(np.asarray(qi)[s], np.asarray(qq)[s], fcw, s)
    return di, dq, -11


def wipe_stream(qi, qq, fcw, n, k, p=1):
    """Verify stream: every capture sample in order, wiped (2*(P+1)*N*K samples)."""
    s = np.arange(2 * (p + 1) * n * k)
    return wipe_samples(np.asarray(qi)[s], np.asarray(qq)[s], fcw, s)


# Engine

def bitreverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def fft(re, im, exp_in, inverse=False):
    """Engine transform. Returns (re, im) 16-bit in natural order, output exponent, largest component."""
    xr = np.array(re, dtype=np.int64)
    xi = np.array(im, dtype=np.int64)
    if inverse:
        xr, xi = xi, xr
    size = len(xr)
    log2m = size.bit_length() - 1
    bound = int(np.abs(xr).sum() + np.abs(xi).sum())
    shift = 0
    while shift < 16 and bound + size > 32767 * (1 << shift):
        shift += 1
    for s in range(1, log2m + 1):
        h = size >> s
        xr = xr.reshape(-1, 2, h)
        xi = xi.reshape(-1, 2, h)
        ar, ai = xr[:, 0, :], xi[:, 0, :]
        cr, ci = xr[:, 1, :], xi[:, 1, :]
        g = np.arange(h) * (16384 // (2 * h))
        wr, wi = FFT_WR[g], FFT_WI[g]
        vr, vi = ar - cr, ai - ci
        br = (vr * wr - vi * wi + (1 << 14)) >> 15
        bi = (vr * wi + vi * wr + (1 << 14)) >> 15
        xr = np.stack([ar + cr, br], axis=1).reshape(-1)
        xi = np.stack([ai + ci, bi], axis=1).reshape(-1)
    order = bitreverse(np.arange(size), log2m)
    xr, xi = xr[order], xi[order]
    if shift > 0:
        xr = (xr + (1 << (shift - 1))) >> shift
        xi = (xi + (1 << (shift - 1))) >> shift
    if inverse:
        xr, xi = xi, xr
    largest = int(max(np.abs(xr).max(), np.abs(xi).max()))
    return xr, xi, signed8(exp_in + shift), largest


def fft_error_bound(re, im, shift):
    """Bound of |D * 2^e - Y| from the engine specification."""
    size = len(re)
    log2m = size.bit_length() - 1
    bound = float(np.abs(re).sum() + np.abs(im).sum())
    return 0.75 * ((1 << shift) + size) + log2m * bound / 16384.0


# Product

def bits(v):
    return int(v).bit_length()


def xmul(spectra, records, h, h_record):
    """Fused conjugate product of one channel.

    spectra: list over phases of (re, im); records: list of (exp, max) per
    phase; h: (re, im) of the replica and h_record its (exp, max).
    Returns (re, im, exp).
    """
    exps = [e for e, _ in records]
    big_e = max(exps)
    zr = 0
    zi = 0
    r_sum = 0
    for (xr, xi), (e, m) in zip(spectra, records):
        a = min(big_e - e, 16)
        zr = zr + rnd(xr, a)
        zi = zi + rnd(xi, a)
        r_sum += int(rnd(m, a))
    hr, hi = (np.asarray(v, dtype=np.int64) for v in h)
    pr = zr * hr + zi * hi
    pi = zi * hr - zr * hi
    sh = max(0, bits(r_sum) + bits(h_record[1]) - 14)
    return rnd(pr, sh), rnd(pi, sh), signed8(big_e + h_record[0] + sh)


# Peak search

def top_two_blocks(power, excl):
    """First peak and best point outside its block-rounded exclusion window (None when all excluded)."""
    size = len(power)
    block = size // 128
    # Rank by (v, -position): argmax returns the lowest position among equals
    first = int(np.argmax(power))
    lo = (first - excl) // block
    hi = (first + excl) // block
    span = hi - lo
    blocks = np.arange(128)
    excluded = (span >= 127) | (np.mod(blocks - lo, 128) <= span)
    allowed = np.repeat(~excluded, block)
    second = None
    if allowed.any():
        second = int(np.argmax(np.where(allowed, power, -1)))
    return first, second


def peak_search(re, im, log2n, excl, threshold):
    """Peak result of one Y frame in natural order: ((pos, val, pass) x 2, sum)."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    power = re * re + im * im
    total = int(power.sum())
    first, second = top_two_blocks(power, excl)
    out = []
    for pos in (first, second):
        if pos is None:
            out.append((0, 0, False))
        else:
            val = int(power[pos])
            out.append((pos, val, (val << (log2n + 9)) >= threshold * total))
    return out, total


def peak_search_float(power, excl):
    """Same search on floating-point power: ((pos, val) x 2, sum)."""
    first, second = top_two_blocks(power, excl)
    out = [(first, float(power[first]))]
    out.append((second, float(power[second])) if second is not None else (0, 0.0))
    return out, float(power.sum())


# Verification decision

def segment_range(chan, pos, n, k, folds):
    """Segment bounds of one member; a position below K reads like one of N or more."""
    full = k <= pos < n
    if chan == 0:
        return (0, folds - 1) if full else (-1, folds)
    return (-2, folds - 3) if full else (-3, folds - 2)


def adjacent(a, b, n):
    """Two positions of one 2N-point frame within one position of each other, across its wrap too."""
    t = (a - b) % (2 * n)
    return min(t, 2 * n - t) <= 1


def member_count(members, peaks, n, p=1):
    """Ns of a member set.

    At P above 1 the two peaks of one channel in a group count as one member
    unless they are adjacent, because noise alone often puts them N apart.
    """
    count = len(members)
    if p > 1:
        for chan in (0, 1):
            own = [m for m in members if peaks[m][0] == chan]
            if len(own) == 2 and not adjacent(peaks[own[0]][1], peaks[own[1]][1], n):
                count -= 1
    return count


def cell_groups(peaks, exps, n, k, folds, nth, strength=None, p=1):
    """Verified groups of a cell in verification order.

    peaks: four (chan, pos, val, pass) in peak-number order; exps: frame
    exponent per channel. Returns (list of verified groups, Ns of the cell); a
    group is a dict with ns, leader, defining, d, lo, hi, members. At a fold
    factor P above 1, Ns counts a channel's two peaks as one member unless
    they are adjacent (see member_count), so agreement at offset N counts
    only across channels; the members, leader and segment range are formed
    as at P = 1.
    """
    kept = [number for number, p in enumerate(peaks) if p[3]]
    if not kept:
        return [], 0
    min_exp = min(exps)

    def exact_strength(p):
        return int(p[2]) << (2 * (exps[p[0]] - min_exp))

    if strength is None:
        strength = exact_strength

    def agree(a, b):
        t = (a - b) % n
        return min(t, n - t) <= 1

    # Distinct member sets, each defined by its lowest defining peak number
    sets = {}
    for number in kept:
        members = tuple(m for m in kept if agree(peaks[number][1], peaks[m][1]))
        sets.setdefault(members, number)
    groups = []
    for members, defining in sets.items():
        leader = min(members, key=lambda m: (-strength(peaks[m]), m))
        d = peaks[leader][1] % n
        lo, hi = -1, folds
        for m in members:
            e = peaks[m][1] % n
            shift = 1 if d - e > n // 2 else (-1 if d - e < -(n // 2) else 0)
            a, b = segment_range(peaks[m][0], peaks[m][1], n, k, folds)
            lo, hi = max(lo, a + shift), min(hi, b + shift)
        groups.append({"ns": member_count(members, peaks, n, p), "leader": leader, "defining": defining,
                       "strength": strength(peaks[leader]), "d": d, "lo": lo, "hi": hi, "members": members})
    cell_ns = max(g["ns"] for g in groups)
    verified = [g for g in groups if g["ns"] >= nth and g["lo"] <= g["hi"]]
    verified.sort(key=lambda g: (-g["ns"], -g["strength"], g["leader"], g["defining"]))
    return verified, cell_ns


def magnitude(ai, aq):
    """Shift-and-add estimate of |AI + jAQ| per sub-block."""
    ai = np.abs(np.asarray(ai, dtype=np.int64))
    aq = np.abs(np.asarray(aq, dtype=np.int64))
    hi = np.maximum(ai, aq)
    lo = np.minimum(ai, aq)
    return np.maximum(hi, hi - (hi >> 3) + (lo >> 1))


def correlate(di, dq, code, phase, offset, n, k, p=1):
    """Time-domain metric of one correlator: chip c(phase + floor((s + offset) / K)).

    The metric sums the magnitudes of the 2*(P+1) sub-blocks of N*K samples
    of the capture.
    """
    blocks = 2 * (p + 1)
    s = np.arange(blocks * n * k, dtype=np.int64)
    chips = code_chips(code)[np.mod(phase + np.floor_divide(s + offset, k), code.length)]
    sign = 1 - 2 * chips.astype(np.int64)
    ai = (np.asarray(di)[:blocks * n * k] * sign).reshape(blocks, n * k).sum(axis=1)
    aq = (np.asarray(dq)[:blocks * n * k] * sign).reshape(blocks, n * k).sum(axis=1)
    return min(int(magnitude(ai, aq).sum()), MASK32)


def refine(qi, qq, code, job, winner_phase, fcw, n, k):
    """Refinement over three bins and offsets; returns (chips, frac, bin delta, fcw)."""
    chips, frac, delta, word, _ = refine_offset(qi, qq, code, job, winner_phase, fcw, n, k)
    return chips, frac, delta, word


def refine_offset(qi, qq, code, job, winner_phase, fcw, n, k):
    """Refinement as above that also returns the refined sample offset (whole capture at the job's P)."""
    p = fold_factor(job)
    step_fcw = job["step_fcw"]
    bins = [(0, fcw), (-1, (fcw - step_fcw) & MASK32), (1, (fcw + step_fcw) & MASK32)]
    table = []
    for delta, word in bins:
        di, dq = wipe_stream(qi, qq, word, n, k, p)
        metrics = {o: correlate(di, dq, code, winner_phase, o, n, k, p) for o in range(-(k + 1), k + 2)}
        table.append((delta, word, metrics))
    best = None
    for order, (delta, word, metrics) in enumerate(table):
        for o in range(-k, k + 1):
            key = (metrics[o], -order, -o)
            if best is None or key > best[0]:
                best = (key, delta, word, o, metrics)
    _, delta, word, o, metrics = best
    m0, mm, mp = metrics[o], metrics[o - 1], metrics[o + 1]
    lo, hi = min(mm, mp), max(mm, mp)
    den = (m0 + hi - 2 * lo) if k == 1 else 2 * (m0 - lo)
    qd = 0 if den == 0 else min(255, (abs(mp - mm) * 256) // den)
    sign = 1 if mp >= mm else -1
    theta = winner_phase * 256 + (o * 256 + sign * qd) // k
    return (theta // 256) % code.length, theta % 256, delta, word, o


def verify_cell(qi, qq, code, job, base, fcw, bin_value, groups, cell_ns, n, k, folds):
    """Verification of a candidate cell over the whole capture at the job's P; returns the m_vdone fields."""
    p = fold_factor(job)
    di, dq = wipe_stream(qi, qq, fcw, n, k, p)
    last_best = None
    for group in groups:
        candidates = []
        for j in range(group["lo"], group["hi"] + 1):
            phase = (base + j * n - group["d"]) % code.length
            candidates.append((correlate(di, dq, code, phase, 0, n, k, p), j, phase))
        metric = max(c[0] for c in candidates)
        winner = next(c for c in candidates if c[0] == metric)
        last_best = winner
        if metric >= job["conf_thr"]:
            chips, frac, delta, word, offset = refine_offset(qi, qq, code, job, winner[2], fcw, n, k)
            return {"confirmed": True, "chips": chips, "frac": frac, "segment": winner[1], "ns": group["ns"],
                    "bin": (bin_value + delta) & 0xFF, "fcw": word, "metric": metric, "offset": offset,
                    "winner_phase": winner[2]}
    return {"confirmed": False, "chips": 0, "frac": 0, "segment": last_best[1] if last_best else 0,
            "ns": cell_ns, "bin": bin_value & 0xFF, "fcw": fcw, "metric": last_best[0] if last_best else 0}


# Sequencer

def fold_factor(job):
    """Fold factor P of a job (JOB_CTRL[26:25] = log2 P, 0 when absent)."""
    return 1 << job.get("log2p", 0)


def coverage(folds, nth, log2n, log2p=0):
    """Coverage C(F, Nth, P) in chips; 0 means no coverage.

    At P above 1 only Nth of 1 and 2 have coverage, (F - 2P)*N for F above 2P.
    """
    if log2p > 0:
        p = 1 << log2p
        if log2p > 2 or nth > 2 or folds <= 2 * p:
            return 0
        return (folds - 2 * p) << log2n
    if nth <= 3 and folds >= 3:
        g = folds - 2
    elif nth == 4 and folds >= 5:
        g = folds - 4
    elif (folds, nth) in ((1, 1), (2, 1), (2, 2)):
        g = 1
    else:
        g = 0
    return g << log2n


def fold_reason(job):
    """Fold reason of a job (17 to 20), 0 when its fold factor is acceptable."""
    log2n, folds, log2k, nth = job["log2n"], job["folds"], job["log2k"], job["nth"]
    log2p = job.get("log2p", 0)
    if log2p > 2 or log2k + log2p > 2 or log2n + log2k + log2p > 14:
        return 17
    p = 1 << log2p
    if p > 1 and nth in (3, 4):
        return 18
    if p > 1 and folds <= 2 * p:
        return 19
    if job.get("excise") and p > 1 and (2 * p + 1) << log2n > 24576:
        return 20
    return 0


def check_job(job, code, link_busy=False):
    """Rejection reason of a job (0 when accepted).

    Reason 5 keeps the table C(F, Nth) of P = 1. Reason 7 compares the step
    with C(F, Nth, P); a job whose fold factor fails reasons 17 to 19 has no
    such coverage and gets its fold reason instead of reason 7.
    """
    log2n, folds, log2k, nth = job["log2n"], job["folds"], job["log2k"], job["nth"]
    log2p = job.get("log2p", 0)
    fold = fold_reason(job)
    if not 10 <= log2n <= 13:
        return 1
    if not 1 <= folds <= 32:
        return 2
    if log2k > 2 or log2n + log2k > 14:
        return 3
    if not 1 <= nth <= 4:
        return 4
    c = coverage(folds, nth, log2n)
    if c == 0:
        return 5
    if job["step"] == 0:
        return 6
    if log2p == 0 and job["step"] > c:
        return 7
    if log2p > 0 and fold not in (17, 18, 19) and job["step"] > coverage(folds, nth, log2n, log2p):
        return 7
    if nth == 1 and job["peak_thr"] == 0:
        return 8
    if link_busy:
        return 9
    if job["bins"] == 0:
        return 10
    if job["span"] == 0 or job["span"] > code.length:
        return 11
    if not 5 <= code.degree <= 25 or code.length == 0:
        return 12
    if job["excl"] >= (1 << log2n):
        return 13
    # Reason 14 (a tracked link) depends on the tracker, not on the job
    if job["handoff"] and job["step_fcw"] > 1 << (31 - log2n - log2k):
        return 15
    if job.get("excise") and job.get("exc_thr", 0) < 0x40:
        return 16
    return fold


def bin_order(count):
    """Signed bin values in search order 0, +1, -1, +2, ..."""
    out = [0]
    step = 1
    while len(out) < count:
        out.append(step)
        if len(out) < count:
            out.append(-step)
        step += 1
    return out


def elapsed(cap_time, ref_time):
    """cap_time - ref_time as a signed 48-bit value."""
    e = (cap_time - ref_time) & ((1 << 48) - 1)
    return e - (1 << 48) if e >= 1 << 47 else e


def window_start(job, code, cap_time):
    e = elapsed(cap_time, job["ref_time"])
    moved = abs(e) >> job["log2k"]
    sign = 1 if e >= 0 else -1
    return (job["win_start"] + sign * moved) % code.length


def step_bases(job, code, w):
    n = 1 << job["log2n"]
    first = w + (n if job["nth"] <= 3 else 0)
    bases = []
    s = 0
    while True:
        bases.append((first + s * job["step"]) % code.length)
        if (s + 1) * job["step"] >= job["span"]:
            break
        s += 1
    return bases


# Frames, bank map and search rate

SPECTRA_BASE = 0x2000
REPLICA_TOP = 0xE000
BANK_WORDS = 0x1000


def x_frames(k, p=1):
    """X frames of a bin in issue order: (chan, phase, window, term u = window*K + phase)."""
    return [(c, u % k, u // k, u) for c in range(2) for u in range(k * p)]


def spectrum_base(c, u, log2n, log2k, log2p=0):
    """Lane word address of spectrum X(c, u).

    P = 1 keeps the map of release 1.1; P above 1 packs the spectra at one
    bank-aligned buffer of max(N, 4096) words each.
    """
    if log2p == 0:
        return SPECTRA_BASE + u * (0x8000 >> log2k) + c * (0x4000 >> log2k)
    size = max(1 << log2n, BANK_WORDS)
    return SPECTRA_BASE + ((c << (log2k + log2p)) + u) * size


def slot_base(s, log2n):
    """Lane word address of replica slot s."""
    return REPLICA_TOP - (s + 1) * max(1 << log2n, BANK_WORDS)


def replica_slots(log2n, log2k, log2p=0):
    """Replica slots that fit between the last spectrum and the top of the replica region."""
    last = spectrum_base(1, (1 << (log2k + log2p)) - 1, log2n, log2k, log2p) + (1 << log2n)
    end = -(-last // BANK_WORDS) * BANK_WORDS
    return (REPLICA_TOP - end) // max(1 << log2n, BANK_WORDS)


def replica_kept(log2n, log2k, log2p, steps):
    """Whether the S replica spectra are kept across bins (S slots fit above the spectra)."""
    return steps <= replica_slots(log2n, log2k, log2p)


def bin_cycles(log2n, log2k, log2p, steps):
    """Frame cycles of one bin: (2KP + 2S)*N with the replica kept, (2KP + 3S)*N otherwise (no stall)."""
    kp = 1 << (log2k + log2p)
    per_step = 2 if replica_kept(log2n, log2k, log2p, steps) else 3
    return (2 * kp + per_step * steps) << log2n


def search_rate(job, code):
    """Steps, kept flag, cycles and chips covered per bin of a job."""
    steps = len(step_bases(job, code, 0))
    log2p = job.get("log2p", 0)
    return {"steps": steps, "slots": replica_slots(job["log2n"], job["log2k"], log2p),
            "kept": replica_kept(job["log2n"], job["log2k"], log2p, steps),
            "cycles": bin_cycles(job["log2n"], job["log2k"], log2p, steps),
            "chips": min(steps * job["step"], code.length)}


class Acquisition:
    """Bit-exact search of one capture.

    job holds log2n, folds, log2k, nth, step, win_start, span, ref_time,
    center_fcw, step_fcw, bins, excl, peak_thr, conf_thr, and optionally
    log2p (fold factor P = 2^log2p, 0 when absent), excise and exc_thr. qi
    and qq hold the 2*(P+1)*N*K capture samples in arrival order. With
    excise set, the search reads the cleaned capture.
    """

    def __init__(self, job, code, qi, qq, cap_time=0):
        self.job = job
        self.code = code
        self.qi = np.asarray(qi, dtype=np.int64)
        self.qq = np.asarray(qq, dtype=np.int64)
        self.cap_time = cap_time
        self.n = 1 << job["log2n"]
        self.k = 1 << job["log2k"]
        self.p = fold_factor(job)
        self.excision = None
        if job.get("excise"):
            # Imported here because the excision model uses this module's engine and wipe
            from xt_excise import excise
            if self.p == 1:
                self.excision = excise(self.qi, self.qq, self.n, self.k, job["exc_thr"])
            elif "p" in inspect.signature(excise).parameters:
                self.excision = excise(self.qi, self.qq, self.n, self.k, job["exc_thr"], p=self.p)
            else:
                raise NotImplementedError("the excision model takes no fold factor")
            self.qi = self.excision["qi"]
            self.qq = self.excision["qq"]
        self.w = window_start(job, code, cap_time)
        self.bases = step_bases(job, code, self.w)
        self.replicas = {}
        self.cells = []

    def replica(self, base):
        if base not in self.replicas:
            r = fold_replica(self.code, base, self.n, self.job["folds"])
            re, im, e, m = fft(r, np.zeros_like(r), 0)
            self.replicas[base] = (re, im, e, m)
        return self.replicas[base]

    def spectra(self, fcw):
        """Engine outputs of the X frames of a bin: [c][u], u = window*K + phase."""
        out = [[], []]
        for c, i, window, _ in x_frames(self.k, self.p):
            di, dq, e = wipe_block(self.qi, self.qq, fcw, self.n, self.k, c, i, window, self.p)
            out[c].append(fft(di, dq, e))
        return out

    def cell(self, spectra, base):
        hr, hi, he, hm = self.replica(base)
        peaks = []
        exps = []
        for c in range(2):
            yr, yi, ye = xmul([(s[0], s[1]) for s in spectra[c]], [(s[2], s[3]) for s in spectra[c]],
                              (hr, hi), (he, hm))
            tr, ti, te, _ = fft(yr, yi, ye, inverse=True)
            result, _ = peak_search(tr, ti, self.job["log2n"], self.job["excl"], self.job["peak_thr"])
            for pos, val, ok in result:
                peaks.append((c, pos, val, ok))
            exps.append(te)
        return peaks, exps

    def run(self, max_cells=None, start=0):
        """Search until detection or the end of the grid; returns the outcome dict.

        start skips the cells an earlier activation visited; visited counts this activation's cells.
        """
        job = self.job
        visited = 0
        index = -1
        for bin_value in bin_order(job["bins"]):
            fcw = (job["center_fcw"] + bin_value * job["step_fcw"]) & MASK32
            spectra = None
            for step, base in enumerate(self.bases):
                index += 1
                if index < start:
                    continue
                if spectra is None:
                    spectra = self.spectra(fcw)
                peaks, exps = self.cell(spectra, base)
                groups, cell_ns = cell_groups(peaks, exps, self.n, self.k, job["folds"], job["nth"], p=self.p)
                visited += 1
                record = {"bin": bin_value, "step": step, "base": base, "peaks": peaks, "exps": exps,
                          "candidate": bool(groups), "ns": cell_ns}
                self.cells.append(record)
                if groups:
                    result = verify_cell(self.qi, self.qq, self.code, job, base, fcw, bin_value, groups,
                                         cell_ns, self.n, self.k, job["folds"])
                    record["verify"] = result
                    if result["confirmed"]:
                        result.update({"state": 3, "visited": visited, "cell_bin": bin_value, "cell_step": step})
                        return self.with_excision(result)
                if max_cells is not None and visited >= max_cells:
                    return self.with_excision({"state": None, "visited": visited})
        return self.with_excision({"state": 4, "visited": visited})

    def with_excision(self, result):
        """Add the excision result fields (all zero without excision)."""
        ex = self.excision
        result["exc_on"] = int(ex is not None)
        result["exc_shift"] = ex["shift"] if ex else 0
        result["exc_zeroed"] = ex["max_zeroed"] if ex else 0
        return result
