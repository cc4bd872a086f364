"""Verifier decision and metric of the current specification on top of the bit-exact model"""
import numpy as np

import xt_model
from xt_code import code_chips
from xt_model import MASK32, wipe_stream


def magnitude(ai, aq):
    """Shift-and-add estimate of sqrt(AI^2 + AQ^2) per sub-block."""
    a = np.abs(np.asarray(ai, dtype=np.int64))
    b = np.abs(np.asarray(aq, dtype=np.int64))
    hi = np.maximum(a, b)
    lo = np.minimum(a, b)
    return np.maximum(hi, hi - (hi >> 3) + (lo >> 1))


def correlate(di, dq, code, phase, offset, n, k):
    """Time-domain metric of one correlator: chip c(phase + floor((s + offset) / K))."""
    s = np.arange(4 * n * k, dtype=np.int64)
    chips = code_chips(code)[np.mod(phase + np.floor_divide(s + offset, k), code.length)]
    sign = 1 - 2 * chips.astype(np.int64)
    ai = (di * sign).reshape(4, n * k).sum(axis=1)
    aq = (dq * sign).reshape(4, n * k).sum(axis=1)
    return min(int(magnitude(ai, aq).sum()), MASK32)


def segment_range(chan, pos, n, k, folds):
    low_or_high = pos < k or pos >= n
    if chan == 0:
        return (-1, folds) if low_or_high else (0, folds - 1)
    return (-3, folds - 2) if low_or_high else (-2, folds - 3)


def cell_groups(peaks, exps, n, k, folds, nth):
    """Verified groups of a cell in verification order, and Ns of the cell."""
    kept = [number for number, p in enumerate(peaks) if p[3]]
    if not kept:
        return [], 0
    min_exp = min(exps)

    def strength(m):
        p = peaks[m]
        return (int(p[2]) << (2 * (exps[p[0]] - min_exp)), -m)

    def agree(a, b):
        t = (a - b) % n
        return min(t, n - t) <= k

    groups = {}
    for i in kept:
        members = tuple(m for m in kept if agree(peaks[i][1], peaks[m][1]))
        if members not in groups:
            groups[members] = i
    out = []
    for members, defining in groups.items():
        leader = max(members, key=strength)
        d = peaks[leader][1] % n
        lo, hi = -1, folds
        for m in members:
            e = peaks[m][1] % n
            shift = 1 if d - e > n // 2 else (-1 if d - e < -(n // 2) else 0)
            a, b = segment_range(peaks[m][0], peaks[m][1], n, k, folds)
            lo, hi = max(lo, a + shift), min(hi, b + shift)
        out.append({"ns": len(members), "leader": leader, "strength": strength(leader), "defining": defining,
                    "d": d, "lo": lo, "hi": hi, "members": members})
    cell_ns = max(g["ns"] for g in out)
    verified = [g for g in out if g["ns"] >= nth and g["lo"] <= g["hi"]]
    verified.sort(key=lambda g: (-g["ns"], tuple(-v for v in g["strength"]), g["defining"]))
    return verified, cell_ns


def refine(qi, qq, code, job, winner_phase, fcw, n, k):
    """Refinement over three bins and offsets; returns (chips, frac, bin delta, fcw)."""
    step_fcw = job["step_fcw"]
    bins = [(0, fcw), (-1, (fcw - step_fcw) & MASK32), (1, (fcw + step_fcw) & MASK32)]
    table = []
    for delta, word in bins:
        di, dq = wipe_stream(qi, qq, word, n, k)
        metrics = {o: correlate(di, dq, code, winner_phase, o, n, k) for o in range(-(k + 1), k + 2)}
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
    return (theta // 256) % code.length, theta % 256, delta, word


def install():
    """Replace the decision, metric and refinement of the bit-exact model with the rules above."""
    xt_model.correlate = correlate
    xt_model.refine = refine

    def groups(peaks, exps, n, k, folds, nth, strength=None):
        return cell_groups(peaks, exps, n, k, folds, nth)

    xt_model.cell_groups = groups
