#!/usr/bin/env python3
"""Cells, capture streams and expected results for the verifier testbench."""
import argparse
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import xt_code  # noqa: E402

CFG = xt_code.CodeConfig()
L = CFG.length
STEP_FCW = 0x00200000
SAT = (1 << 32) - 1


class Job:
    def __init__(self, log2n, f, nth, conf, log2k=0, log2p=0):
        self.step_fcw = STEP_FCW
        self.log2n = log2n
        self.n = 1 << log2n
        self.log2k = log2k
        self.k = 1 << log2k
        self.log2p = log2p
        self.p = 1 << log2p
        self.f = f
        self.nth = nth
        self.conf = conf


# Decision model

def stronger(a, b):
    """Peak a = (val, exp) is stronger than b, comparing val * 4^exp exactly."""
    va, ea = a
    vb, eb = b
    if va == 0:
        return False
    if vb == 0:
        return True
    lo = min(ea, eb)
    return (va << (2 * (ea - lo))) > (vb << (2 * (eb - lo)))


def decide(job, peaks):
    """peaks: four (pos, val, passed, exp) in the order ch0 p0, ch0 p1, ch1 p0, ch1 p1."""
    n, k = job.n, job.k
    kept = [p[2] for p in peaks]

    def agree(a, b):
        t = (peaks[a][0] - peaks[b][0]) % n
        return min(t, (n - t) % n) <= 1

    def adjacent(a, b):
        t = (peaks[a][0] - peaks[b][0]) % (2 * n)
        return min(t, 2 * n - t) <= 1

    def size(members):
        # Folded, a channel's two agreeing peaks that are not adjacent lie N apart and count once
        count = len(members)
        if job.p > 1:
            for a, b in ((0, 1), (2, 3)):
                if a in members and b in members and not adjacent(a, b):
                    count -= 1
        return count

    # Both peaks of a channel carry the exponent of their frame, which is the first peak's
    key = [(p[1], peaks[i & 2][3]) for i, p in enumerate(peaks)]
    groups = []
    masks = []
    for i in range(4):
        if not kept[i]:
            masks.append(None)
            continue
        mask = tuple(j for j in range(4) if kept[j] and agree(i, j))
        masks.append(mask)
    cell_ns = 0
    for i in range(4):
        if masks[i] is None or masks[i] in masks[:i]:
            continue
        members = masks[i]
        lead = members[0]
        for j in members[1:]:
            if stronger(key[j], key[lead]):
                lead = j
        d = peaks[lead][0] % n
        lo, hi = -1, job.f
        for j in members:
            upper = peaks[j][0] >= n or peaks[j][0] < k
            if j < 2:
                rng = (-1, job.f) if upper else (0, job.f - 1)
            else:
                rng = (-3, job.f - 2) if upper else (-2, job.f - 3)
            # Shift into the leader's reading across the wrap of position mod N
            e = peaks[j][0] % n
            shift = 1 if 2 * (d - e) > n else (-1 if 2 * (d - e) < -n else 0)
            lo, hi = max(lo, rng[0] + shift), min(hi, rng[1] + shift)
        ns = size(members)
        cell_ns = max(cell_ns, ns)
        if ns >= job.nth and lo <= hi:
            groups.append(dict(index=i, ns=ns, lead=lead, d=peaks[lead][0] % n, lo=lo, hi=hi))

    def before(a, b):
        if a["ns"] != b["ns"]:
            return a["ns"] > b["ns"]
        if stronger(key[a["lead"]], key[b["lead"]]):
            return True
        if stronger(key[b["lead"]], key[a["lead"]]):
            return False
        if a["lead"] != b["lead"]:
            return a["lead"] < b["lead"]
        return a["index"] < b["index"]

    ordered = []
    for g in groups:
        rank = sum(1 for h in groups if h is not g and before(h, g))
        ordered.append((rank, g))
    ordered.sort(key=lambda x: x[0])
    return cell_ns, [g for _, g in ordered]


# Correlator model

def magnitude(a, b):
    """Sub-block magnitude max(hi, hi - hi/8 + lo/2) with floors."""
    hi, lo = max(abs(a), abs(b)), min(abs(a), abs(b))
    return max(hi, hi - (hi >> 3) + (lo >> 1))


def magnitude_sum(a, b):
    """The former sub-block term |AI| + |AQ|, for comparison only."""
    return abs(a) + abs(b)


def correlate(job, stream, start, offset, term=magnitude):
    """Metric of a correlator with start phase (including floor(o/K)) and sub-chip o mod K."""
    nk = job.n * job.k
    blocks = 2 * (job.p + 1)
    s = np.arange(blocks * nk)
    sub = offset % job.k
    chips = xt_code.code_at(CFG, start + (s + sub) // job.k)
    signs = 1 - 2 * chips.astype(np.int64)
    i = stream[:, 0].astype(np.int64) * signs
    q = stream[:, 1].astype(np.int64) * signs
    metric = 0
    for b in range(blocks):
        metric += term(int(i[b * nk:(b + 1) * nk].sum()), int(q[b * nk:(b + 1) * nk].sum()))
    return min(metric, SAT)


def verify(job, cell_ns, groups, base, fcw, binidx, streams, term=magnitude):
    n, k = job.n, job.k
    step = job.step_fcw
    result = None
    best = None
    for g in groups:
        best = None
        for j in range(g["lo"], g["hi"] + 1):
            phase = (base + j * n - g["d"]) % L
            m = correlate(job, streams[fcw], phase, 0, term)
            if best is None or m > best[0]:
                best = (m, j, phase, g["ns"])
        if best[0] >= job.conf:
            result = best
            break
    if result is None:
        return dict(confirmed=0, chips=0, frac=0, segment=best[1] & 0xFF, ns=cell_ns, bin=binidx & 0xFF,
                    fcw=fcw, metric=best[0])
    metric, seg, qw, ns = result
    rows = []
    for rb, delta in enumerate((0, -step, step)):
        bf = (fcw + delta) & 0xFFFFFFFF
        row = {}
        for o in range(-(k + 1), k + 2):
            row[o] = correlate(job, streams[bf], (qw + (o // k)) % L, o, term)
        rows.append(row)
    rbest = None
    for rb in range(3):
        for o in range(-k, k + 1):
            m = rows[rb][o]
            if rbest is None or m > rbest[0]:
                rbest = (m, rb, o)
    m0, rb, o = rbest
    mm, mp = rows[rb][o - 1], rows[rb][o + 1]
    lo, hi = min(mm, mp), max(mm, mp)
    num = hi - lo
    den = (m0 + hi - 2 * lo) if k == 1 else 2 * (m0 - lo)
    q = 0 if den == 0 else min(255, (num * 256) // den)
    sq = -q if mp < mm else q
    toff = (o * 256 + sq) >> job.log2k
    chips = (qw + (toff >> 8)) % L
    frac = toff & 0xFF
    bins = (binidx + (0, -1, 1)[rb]) & 0xFF
    rfcw = (fcw + (0, -step, step)[rb]) & 0xFFFFFFFF
    return dict(confirmed=1, chips=chips, frac=frac, segment=seg & 0xFF, ns=ns, bin=bins, fcw=rfcw, metric=metric)


# Capture synthesis

def make_streams(job, rng, fcw, sig):
    """Wiped capture at the cell's word and at bin -1 and +1."""
    nk = job.n * job.k
    samples = 2 * (job.p + 1) * nk
    s = np.arange(samples)
    base = np.zeros((samples, 2))
    if sig is not None:
        theta, amp, flip, frac, bin_err = sig[:5]
        # Chip-area samples: a sample straddles chips m and m+1 with weights 1-f and f
        pos = (theta * job.k + s) / job.k
        whole = np.floor(pos).astype(np.int64)
        fpart = frac
        c0 = 1 - 2 * xt_code.code_at(CFG, whole).astype(np.int64)
        c1 = 1 - 2 * xt_code.code_at(CFG, whole + 1).astype(np.int64)
        wave = (1 - fpart) * c0 + fpart * c1
        if flip is not None:
            wave[flip:] *= -1
        carrier = sig[6] if len(sig) > 6 else 0.0
        phase = 2 * np.pi * bin_err * job.step_fcw / 2.0**32 * s + np.radians(carrier)
        base[:, 0] = amp * wave * np.cos(phase)
        base[:, 1] = amp * wave * np.sin(phase)
    noise = sig[5] if sig is not None and len(sig) > 5 else 300
    base += np.array([[rng.gauss(0, noise), rng.gauss(0, noise)] for _ in range(samples)])
    streams = {}
    for delta, shift in ((0, 0), (-job.step_fcw, -1), (job.step_fcw, 1)):
        phase = -2 * np.pi * shift * job.step_fcw / 2.0**32 * s
        rot_i = base[:, 0] * np.cos(phase) - base[:, 1] * np.sin(phase)
        rot_q = base[:, 0] * np.sin(phase) + base[:, 1] * np.cos(phase)
        data = np.stack([np.round(rot_i), np.round(rot_q)], axis=1).clip(-32768, 32767).astype(np.int64)
        streams[(fcw + delta) & 0xFFFFFFFF] = data
    return streams


def peak(pos, val, passed, exp):
    return (pos, val, passed, exp)


def fold(job, rng, log2p):
    """Make the job a folded one that the queue accepts: F above 2P, Nth of 1 or 2."""
    job.log2p = log2p
    job.p = 1 << log2p
    if job.f <= 2 * job.p:
        job.f = rng.choice([f for f in (6, 8, 10, 12) if f > 2 * job.p])
    if job.nth > 2:
        job.nth = (job.nth - 1) % 2 + 1


def covered(job, rng):
    """Segment j of a true phase that every window of both channels meets."""
    return rng.randrange(0, job.f - 2 * job.p)


def build_cells(mode, rng, count, log2p=0):
    if log2p and mode == "halfchip":
        raise SystemExit("Nth = 4 takes no folded job")
    cells = []
    for c in range(count):
        if mode == "cycles":
            job = Job(12, 10, 1, 100000)
        else:
            job = Job(10, rng.choice([4, 6, 8, 10]), rng.randrange(1, 5), 1000000)
        if log2p:
            fold(job, rng, log2p)
        n = job.n
        base = rng.randrange(L)
        fcw = rng.randrange(1 << 32)
        binidx = rng.randrange(-20, 20)
        sig = None
        d = rng.randrange(n)
        j = rng.randrange(0, max(1, job.f - 2))
        big = (rng.randrange(1 << 30, 1 << 32), rng.randrange(-3, 3))
        if mode == "edge":
            # Kept positions exactly at N - 1, N, 2N - 1 and 0, where the segment rows change
            job.nth = 1
            far = [n // 2 + rng.randrange(-100, 100), n + n // 2 + rng.randrange(-100, 100)]
            sets = [([n, far[0], far[1], far[0]], [1, 0, 0, 0]),
                    ([n - 1, n, far[1], far[0]], [1, 1, 0, 0]),
                    ([far[0], far[1], n, far[1]], [0, 0, 1, 0]),
                    ([n - 1, far[1], n, far[0]], [1, 0, 1, 0]),
                    ([2 * n - 1, 0, n - 1, n], [1, 1, 1, 1]),
                    ([0, n, n - 1, 2 * n - 1], [1, 1, 1, 1])]
            poss, keep = sets[c % len(sets)]
            peaks = [peak(p, rng.randrange(1 << 32, 1 << 33), bool(k), 0) for p, k in zip(poss, keep)]
        elif mode == "halfchip":
            # K = 1, Nth = 4: a half-chip delay splits every peak over two adjacent positions
            job.nth = 4
            job.f = rng.choice([6, 8, 10])
            job.conf = 2000000
            j = rng.randrange(0, job.f - 2)
            d = [n - 1, rng.randrange(n - 1), n // 2 - 1, rng.randrange(n - 1)][c % 4]
            phi = (base + j * n - d - 1) % L
            sig = (phi, 2000, None, 0.5, 0, 300)
            poss = []
            for ch in range(2):
                poss += [(d + rng.randrange(2)) % (2 * n), (d + n + rng.randrange(2)) % (2 * n)]
            peaks = [peak(p, rng.randrange(1 << 31, 1 << 32), True, big[1]) for p in poss]
        elif mode == "phase":
            # Noise-free signal at carrier phases 0, 22.5 and 45 degrees, neighbour bins close in metric
            job.nth = 2
            job.f = max(job.f, 6)
            job.conf = 2000000
            job.step_fcw = 0x00100000
            j = rng.randrange(1, job.f - 3)
            if log2p:
                j = covered(job, rng)
            phi = (base + j * n - d) % L
            carrier = (0.0, 22.5, 45.0)[c % 3]
            frac = (0.0, 0.25)[(c // 3) % 2]
            sig = (phi, 2000, None, frac, 0, 0.0, carrier)
            poss = [d, d + n, d, d + n]
            peaks = [peak(p, big[0] - i, True, big[1]) for i, p in enumerate(poss)]
        elif mode == "decide":
            # Random positions, some agreeing, with the given threshold count
            pick = rng.random()
            if mode == "cycles" or pick < 0.3:
                poss = [rng.randrange(2 * n) for _ in range(4)]
                if mode == "cycles":
                    poss = [d + n, rng.randrange(2 * n), rng.randrange(2 * n), rng.randrange(2 * n)]
            elif pick < 0.55:
                poss = [d, d + n, d, d + n]
            elif pick < 0.7:
                poss = [d, rng.randrange(2 * n), d, rng.randrange(2 * n)]
            elif pick < 0.85:
                poss = [rng.choice([1, n, n + 1, 0]), rng.randrange(2 * n), rng.choice([1, n, 0]), d]
            elif pick < 0.92:
                poss = [d, (d + 7) % (2 * n), (d + 7 + n) % (2 * n), d + n]
            else:
                poss = [d, (d + 1 + n) % (2 * n), (d + 1) % (2 * n), (d + 2 + n) % (2 * n)]
            if log2p and rng.random() < 0.5:
                # A channel's two peaks N apart within a position, or adjacent
                second = (d + n + rng.choice([-1, 0, 1])) % (2 * n)
                poss = [d, second, rng.choice([d, (d + 1) % (2 * n), rng.randrange(2 * n)]), rng.randrange(2 * n)]
                if rng.random() < 0.3:
                    poss[2], poss[3] = poss[0], (poss[0] + 1) % (2 * n)
            if mode == "cycles":
                job.nth = 1
            peaks = [peak(p, rng.randrange(1 << 33), rng.random() < 0.85, rng.randrange(-2, 3)) for p in poss]
            if rng.random() < 0.3:
                peaks = [peak(p[0], 5000, p[2], 0) for p in peaks]
            if mode == "cycles":
                peaks[0] = peak(d + n, 1 << 32, True, 0)
                for i in range(1, 4):
                    peaks[i] = peak(peaks[i][0], 1000, False, 0)
        else:
            job.nth = rng.choice([1, 2, 3, 4]) if mode == "signal" else 2
            job.conf = 2000000
            if mode == "cycles":
                j = rng.randrange(-1, job.f + 1)
            elif job.nth == 4 or mode != "signal":
                job.f = max(job.f, 6)
                j = rng.randrange(1, job.f - 3)
            if log2p:
                fold(job, rng, log2p)
                if mode != "cycles":
                    j = covered(job, rng)
            phi = (base + j * n - d) % L
            frac = 0.0
            if mode == "frac":
                frac = rng.choice([0.0, 0.125, 0.25, 0.4, 0.5, 0.6, 0.75, 0.9])
            flip = None
            if mode == "transition":
                flip = rng.choice([2 * n + n // 2 + 37, n // 3, 3 * n + 5])
            amp = 600 if mode == "weak" else 2000
            bin_err = 1 if mode == "bin" else 0
            noise = 0.0 if mode == "frac" else 300
            if frac > 0.5:
                # Nearest chip is the candidate: the true phase lies below it
                phi = (phi - 1) % L
            sig = (phi, amp, flip, frac, bin_err, noise)
            poss = [d, d + n, d, d + n]
            peaks = [peak(p, big[0] - i, True, big[1]) for i, p in enumerate(poss)]
            if mode == "twogroups":
                # Nth = 1: a stronger noise peak group first, the signal group second
                job.nth = 1
                wrong = (d + 100) % n
                peaks = [peak(wrong, big[0], True, big[1] + 1), peak(d + n, big[0], True, big[1]),
                         peak(d, 1000, False, 0), peak((d + 300) % (2 * n), 1000, False, 0)]
            if mode == "weak":
                job.conf = 60 * 2 * (job.p + 1) * n * job.k * 2 * 10
            if mode == "cycles":
                # One passing peak at N or above: the widest segment range
                job.nth = 1
                job.f = 10
                job.conf = 8000000
                peaks = [peak(d + n, big[0], True, 0), peak(rng.randrange(2 * n), 5, False, 0),
                         peak(d, 5, False, 0), peak(d + n, 5, False, 0)]
        job_peaks = peaks
        cell_ns, groups = decide(job, job_peaks)
        streams = make_streams(job, rng, fcw, sig)
        res = verify(job, cell_ns, groups, base, fcw, binidx, streams) if groups else None
        if mode == "halfchip":
            # The split peak must be found and refined to within 1/8 chip
            truth = int(round((sig[0] + sig[3]) * 256))
            got = res["chips"] * 256 + res["frac"] if res else None
            err = None if got is None else (got - truth + L * 128) % (L * 256) - L * 128
            if res is None or not res["confirmed"] or abs(err) > 32:
                raise SystemExit("half-chip cell %d not refined: %s, error %s" % (c, res, err))
        if mode == "phase":
            former = verify(job, cell_ns, groups, base, fcw, binidx, streams, magnitude_sum)
            print("cell %d: carrier %.1f deg, bin with |AI| + |AQ| %d, with the magnitude %d, true %d"
                  % (c, sig[6], former["bin"], res["bin"], binidx & 0xFF))
            if not res["confirmed"] or res["bin"] != binidx & 0xFF:
                raise SystemExit("phase cell %d refined to the wrong bin" % c)
        cells.append(dict(job=job, peaks=job_peaks, base=base, fcw=fcw, bin=binidx & 0xFF, step=c * 3 + 1,
                          groups=groups, cell_ns=cell_ns, streams=streams, res=res, sig=sig))
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plus = parser.parse_known_args()
    opts = dict(a[1:].split("=", 1) for a in plus if a.startswith("+") and "=" in a)
    mode = opts.get("MODE", "decide")
    count = int(opts.get("CELLS", "6"))
    log2p = int(opts.get("LOG2P", "0"))
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    chips = xt_code.code_chips(CFG)
    (out / "code.txt").write_text("\n".join(str(int(b)) for b in chips) + "\n")
    cells = build_cells(mode, rng, count, log2p)
    lines = ["%x" % len(cells)]
    for index, cell in enumerate(cells):
        job = cell["job"]
        res = cell["res"]
        desc_common = ((job.log2n << 5) | (cell["step"] << 12) | (cell["bin"] << 28) | (cell["base"] << 68)
                       | (cell["fcw"] << 93) | 2)
        head = "C %x %x %x %x %x %x %x %x %x %x" % (job.log2n, job.log2k, job.f, job.nth, job.conf, job.step_fcw,
                                                    cell["step"], cell["bin"], int(res is not None), job.log2p)
        lines.append(head)
        for ch in range(2):
            p0 = cell["peaks"][2 * ch]
            p1 = cell["peaks"][2 * ch + 1]
            desc = desc_common | (ch << 2)
            lines.append("P %032x %x %x %x %x %x %x %x" % (desc, p0[0], p0[1], int(p0[2]), p1[0], p1[1], int(p1[2]),
                                                          p0[3] & 0xFF))
        slots = []
        for g in range(4):
            if g < len(cell["groups"]):
                grp = cell["groups"][g]
                slots.append("1 %x %x %x %x" % (grp["ns"], grp["d"], grp["lo"] & 0xFF, grp["hi"] & 0xFF))
            else:
                slots.append("0 0 0 0 0")
        lines.append("G %x %s" % (cell["cell_ns"], " ".join(slots)))
        if res is not None:
            lines.append("R %x %x %x %x %x %x %x %x" % (res["confirmed"], res["chips"], res["frac"], res["segment"],
                                                       res["ns"], res["bin"], res["fcw"], res["metric"]))
            lines.append("%x" % len(cell["streams"]))
            for fcw, data in cell["streams"].items():
                name = "stream_%d_%08x.txt" % (index, fcw)
                lines.append("S %x %s" % (fcw, name))
                words = ((data[:, 0] & 0xFFFF) << 16) | (data[:, 1] & 0xFFFF)
                (out / name).write_text("\n".join("%08x" % w for w in words) + "\n")
        groups = ", ".join("ns %d d %d j %d..%d" % (g["ns"], g["d"], g["lo"], g["hi"]) for g in cell["groups"])
        sig = cell["sig"]
        truth = ""
        if sig is not None:
            truth = " true phase %.4f" % ((sig[0] + sig[3]) % L)
        print("cell %d: N %d P %d F %d Nth %d groups [%s]%s -> %s" % (index, job.n, job.p, job.f, job.nth, groups, truth, res))
    (out / "cells.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
