"""Floating-point model of the dual-channel folded-replica acquisition"""
import numpy as np

from xt_code import code_signs, fold_replica


def capture_length(n, k, p=1):
    """Samples in a capture at fold factor P: 2*(P+1)*N*K."""
    return 2 * (p + 1) * n * k


def split_blocks(x, n, k, p=1):
    """Return blocks[c][u] of 2N samples: channel c, term u = window*K + phase.

    Window w of channel c and phase i holds positions w*N .. w*N + 2N - 1 of
    the (P+1)*N positions of that channel and phase; at P = 1 the terms are
    the K phases.
    """
    x = np.asarray(x)[:capture_length(n, k, p)]
    positions = x.reshape(2, (p + 1) * n, k).transpose(0, 2, 1)
    if p == 1:
        return positions
    terms = [positions[:, u % k, (u // k) * n:(u // k) * n + 2 * n] for u in range(k * p)]
    return np.stack(terms, axis=1)


def wipe(x, fcw, start=0):
    """Remove a carrier of fcw cycles per sample from a capture."""
    t = np.arange(start, start + len(x), dtype=np.float64)
    return np.asarray(x) * np.exp(-2j * np.pi * fcw * t)


def replica_spectrum(code, base, n, folds):
    return np.fft.fft(fold_replica(code, base, n, folds).astype(np.float64))


def correlate(blocks, spectrum):
    """Circular correlation of each channel, fused over the terms: y_c(d) = sum_u sum_m x_cu(m+d) r(m)."""
    spectra = np.fft.fft(blocks, axis=-1)
    fused = (spectra * np.conj(spectrum)[None, None, :]).sum(axis=1)
    return np.fft.ifft(fused, axis=-1)


def top_two(power, excl):
    """Largest value and largest value outside the circular exclusion window of the first."""
    size = len(power)
    first = int(np.argmax(power))
    distance = np.abs(np.arange(size) - first)
    distance = np.minimum(distance, size - distance)
    masked = np.where(distance <= excl, -np.inf, power)
    second = int(np.argmax(masked))
    return [(first, float(power[first])), (second, float(power[second]))]


def peaks(y, excl, threshold=0):
    """Two kept peaks per channel with their peak-to-mean pass flags."""
    out = []
    for c in range(2):
        power = np.abs(y[c]) ** 2
        total = power.sum()
        size = len(power)
        for pos, val in top_two(power, excl):
            out.append((c, pos, val, size * val * 256.0 >= threshold * total))
    return out


def agreement(kept, n, p=1):
    """Largest group of passing positions that are equal or N apart: (Ns, d, members).

    At P above 1 a channel's two peaks N apart count as one member, so Ns is
    the number of channels in the group.
    """
    best = None
    passing = [q for q in kept if q[3]]
    for residue in sorted({q[1] % n for q in passing}):
        members = [q for q in passing if q[1] % n == residue]
        size = len(members) if p == 1 else len({m[0] for m in members})
        score = (size, max(m[2] for m in members))
        if best is None or score > best[0]:
            best = (score, residue, members)
    if best is None:
        return 0, None, []
    return best[0][0], best[1], best[2]


def candidate_phases(base, n, folds, d, length):
    """Code phases at the capture start for j = -1 .. F."""
    return [int((base + j * n - d) % length) for j in range(-1, folds + 1)]


def td_metric(x, code, phase, n, k, offset=0, p=1):
    """Sum over the 2*(P+1) N*K sub-blocks of |correlation| with the code at a phase (chips) and sample offset."""
    total = capture_length(n, k, p)
    s = np.arange(total) + offset
    chips = code_signs(code)[np.mod(phase + np.floor_divide(s, k), code.length)]
    prod = np.asarray(x)[:total] * chips
    return float(np.abs(prod.reshape(2 * (p + 1), n * k).sum(axis=1)).sum())


def cell(x, code, base, n, folds, k, excl=0, threshold=0, p=1):
    """One grid cell on a wiped capture: kept peaks, agreement and correlation output."""
    y = correlate(split_blocks(x, n, k, p), replica_spectrum(code, base, n, folds))
    kept = peaks(y, excl, threshold)
    ns, d, members = agreement(kept, n, p)
    return {"y": y, "kept": kept, "ns": ns, "d": d, "members": members}


def verify(x, code, base, n, folds, k, d, p=1):
    """Time-domain check of every candidate phase: return (best phase, metric, all metrics)."""
    metrics = []
    for phase in candidate_phases(base, n, folds, d, code.length):
        metrics.append((td_metric(x, code, phase, n, k, 0, p), phase))
    metric, phase = max(metrics)
    return phase, metric, metrics


def step_bases(window_start, span, step, n, folds, nth, length):
    """Replica bases of a pass over a window: p_s = W + N + s*step (Nth <= 3), W + s*step (Nth = 4)."""
    first = window_start + (n if nth <= 3 else 0)
    count = 0
    covered = 0
    bases = []
    while covered < span:
        bases.append(int((first + count * step) % length))
        count += 1
        covered += step
    return bases


def coverage(folds, nth, n, p=1):
    """Largest step in chips that leaves no phase unsearched with full peaks alone.

    At P above 1 (Nth of 1 or 2 only) the windows of channel 2 reach segment
    j + 2P, so the coverage is (F - 2P)*N.
    """
    if p > 1:
        return max(0, (folds - 2 * p) * n) if nth <= 2 else 0
    if nth <= 3:
        return max(0, (folds - 2) * n)
    return max(0, (folds - 4) * n)


def search(x, code, job, bins_fcw):
    """Search a capture cell by cell; return the first confirmed detection or None.

    job is a dict with n, folds, k, nth, window_start, span, step, excl,
    threshold and conf, and optionally p (fold factor, 1 when absent); x is
    the capture of 2*(P+1)*N*K samples from the capture start; bins_fcw
    lists (bin, fcw) in search order.
    """
    n, folds, k = job["n"], job["folds"], job["k"]
    p = job.get("p", 1)
    bases = step_bases(job["window_start"], job["span"], job["step"], n, folds, job["nth"], code.length)
    visited = 0
    for bin_index, fcw in bins_fcw:
        wiped = wipe(x, fcw)
        for step_index, base in enumerate(bases):
            visited += 1
            result = cell(wiped, code, base, n, folds, k, job.get("excl", 0), job.get("threshold", 0), p)
            if result["ns"] >= job["nth"]:
                phase, metric, _ = verify(wiped, code, base, n, folds, k, result["d"], p)
                if metric >= job.get("conf", 0):
                    return {"bin": bin_index, "fcw": fcw, "step": step_index, "phase": phase,
                            "metric": metric, "ns": result["ns"], "visited": visited}
    return None


# Interference excision

def excision_window(n, f, last=2):
    """Exact sin^2 window of frame f (0 to last, last = 2P), 2N points."""
    rise = np.sin(np.pi * (np.arange(n) + 0.5) / (2 * n)) ** 2
    first = np.ones(n) if f == 0 else rise
    second = np.ones(n) if f == last else 1.0 - rise
    return np.concatenate([first, second])


def excise(x, n, k, thr, p=1):
    """Clean a complex capture of 2*(P+1)*N*K samples; thr in 1/16 units as in JOB_EXCISE.

    Each phase is cleaned as 2P + 1 frames of 2N at a hop of N. Returns
    (cleaned capture, largest zeroed count of a frame).
    """
    total = capture_length(n, k, p)
    x = np.asarray(x, dtype=np.complex128)[:total]
    factor = thr / 16.0
    out = np.zeros_like(x)
    largest = 0
    for i in range(k):
        phase = x[i::k]
        cleaned = np.zeros(total // k, dtype=np.complex128)
        for f in range(2 * p + 1):
            spectrum = np.fft.fft(phase[f * n:f * n + 2 * n] * excision_window(n, f, 2 * p))
            power = np.abs(spectrum) ** 2
            floor = power <= factor * power.mean()
            zero = power > factor * power[floor].mean()
            largest = max(largest, int(zero.sum()))
            spectrum[zero] = 0.0
            cleaned[f * n:f * n + 2 * n] += np.fft.ifft(spectrum)
        out[i::k] = cleaned
    return out, largest
