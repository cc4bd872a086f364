"""Bit-exact model of interference excision"""
import numpy as np

import xt_model as xm

THR_MIN = 0x40
SHIFT_SPAN = 14
TARGET_BITS = 4


def window_table():
    """Rising half of the window, 1,024 weights with 15 fraction bits."""
    j = np.arange(512)
    low = np.floor(32768 * np.sin(np.pi * (j + 0.5) / 2048) ** 2 + 0.5).astype(np.int64)
    return np.concatenate([low, 32768 - low[::-1]])


WINDOW = window_table()


def frame_count(p):
    """Frames per phase at fold factor P: 2P + 1."""
    return 2 * p + 1


def frame_weights(n, f, p=1):
    """Weights of the 2N points of frame f (0 to 2P)."""
    h = n.bit_length() - 1 - 10
    rise = WINDOW[np.arange(n) >> h]
    first = np.full(n, 32768, dtype=np.int64) if f == 0 else rise
    second = np.full(n, 32768, dtype=np.int64) if f == 2 * p else 32768 - rise
    return np.concatenate([first, second])


def phase_samples(n, k, i, p=1):
    """Capture sample index of every position u (0 .. 2(P+1)N - 1) of phase i."""
    u = np.arange(2 * (p + 1) * n)
    return u * k + i


def fits(n, p):
    """The 2P+1 frames of a phase fit the banks outside the capture (rejection reason 20 otherwise)."""
    return p == 1 or (2 * p + 1) * n <= 24576


# Capture layout with the channels in separate banks

def layout(n, k, p=1):
    s = np.arange(2 * (p + 1) * n * k)
    c = s // ((p + 1) * n * k)
    i = s % k
    m = (s % ((p + 1) * n * k)) // k
    b = m // n
    lane = (b & 1).astype(np.int64)
    address = c * 0x1000 + (b >> 1) * (n * k // 4) + i * (n // 4) + (m % n) // 4
    return lane, address, m % 4


def capture_words(qi, qq, n, k, p=1):
    """Lane words 0x0000-0x1FFF of both lanes for 2(P+1)*N*K samples; shape (2, 0x2000)."""
    lane, address, byte = layout(n, k, p)
    total = 2 * (p + 1) * n * k
    value = ((np.asarray(qq[:total], dtype=np.int64) & 0xF) << 4) | (np.asarray(qi[:total], dtype=np.int64) & 0xF)
    words = np.zeros((2, 0x2000), dtype=np.int64)
    np.add.at(words, (lane, address), value << (8 * byte))
    return words


def unpack_capture(words, n, k, p=1):
    lane, address, byte = layout(n, k, p)
    value = (np.asarray(words)[lane, address] >> (8 * byte)) & 0xFF
    qi = ((value & 0xF) ^ 8) - 8
    qq = (((value >> 4) & 0xF) ^ 8) - 8
    return qi.astype(np.int64), qq.astype(np.int64)


# Stages

def windowed_frame(qi, qq, n, k, i, f, p=1):
    """Engine input of forward frame (i, f): wipe with no Doppler, then the window; exponent -11."""
    s = phase_samples(n, k, i, p)[f * n:f * n + 2 * n]
    di, dq = xm.wipe_samples(np.asarray(qi)[s], np.asarray(qq)[s], 0, s)
    w = frame_weights(n, f, p)
    return (di * w + (1 << 14)) >> 15, (dq * w + (1 << 14)) >> 15, -11


def scan(power, total, log2m, thr):
    """Floor of one spectrum: (F, C, mask of floor bins)."""
    floor = (power << (log2m + 4)) <= thr * total
    return int(power[floor].sum()), int(floor.sum()), floor


def zero_mask(power, floor_sum, count, thr):
    return ((count * power) << 4) > thr * floor_sum


def bitlength(v):
    return int(v).bit_length()


def frame_scale(exp, floor_sum):
    """Output exponent g_t that a frame alone would ask for."""
    return exp - ((TARGET_BITS - bitlength(floor_sum)) // 2)


def activation_scale(exps, floor_sums, log2m):
    """(G, shift) of an activation from the forward exponents and floor sums of its frames."""
    g = max(frame_scale(e, fs) for e, fs in zip(exps, floor_sums))
    big_g = min(log2m + 1, max(log2m - SHIFT_SPAN, g))
    return big_g, big_g - log2m + SHIFT_SPAN


def rnd(v, a):
    v = np.asarray(v, dtype=np.int64)
    return (v + (1 << (a - 1))) >> a if a > 0 else v


def requantize(z, r):
    z = np.asarray(z, dtype=np.int64)
    v = rnd(z, r) if r >= 0 else z << min(-r, 3)
    return np.clip(v, -7, 7)


def pack_phase(times, n, big_g):
    """Cleaned (qi, qq) of the 2(P+1)N positions of one phase from its 2P+1 time frames."""
    count = len(times)
    out_i = np.zeros((count + 1) * n, dtype=np.int64)
    out_q = np.zeros((count + 1) * n, dtype=np.int64)
    for half in range(count + 1):
        # Frames that hold positions half*N .. half*N + N - 1
        holders = [f for f in range(count) if f <= half <= f + 1]
        big_e = max(times[f][2] for f in holders)
        zr = 0
        zi = 0
        for f in holders:
            yr, yi, ey = times[f][0], times[f][1], times[f][2]
            part = slice((half - f) * n, (half - f + 1) * n)
            a = min(big_e - ey, 16)
            zr = zr + rnd(yr[part], a)
            zi = zi + rnd(yi[part], a)
        r = big_g - big_e
        out_i[half * n:(half + 1) * n] = requantize(zr, r)
        out_q[half * n:(half + 1) * n] = requantize(zi, r)
    return out_i, out_q


def excise(qi, qq, n, k, thr, p=1):
    """Clean a capture of 4-bit samples at fold factor P (2P+1 frames per phase).

    Returns a dict with the cleaned qi, qq and capture words, G, shift, the
    zeroed count of every frame and its largest value, and frames[(i, f)]
    holding every intermediate of that frame.
    """
    total = 2 * (p + 1) * n * k
    per_phase = frame_count(p)
    qi = np.asarray(qi, dtype=np.int64)[:total]
    qq = np.asarray(qq, dtype=np.int64)[:total]
    log2m = (2 * n).bit_length() - 1
    order = [(i, f) for f in range(per_phase) for i in range(k)]
    frames = {}

    # Forward frames, power sums and scans
    for i, f in order:
        wr, wi, we = windowed_frame(qi, qq, n, k, i, f, p)
        xr, xi, ex, xmax = xm.fft(wr, wi, we)
        power = xr * xr + xi * xi
        total = int(power.sum())
        floor_sum, count, floor = scan(power, total, log2m, thr)
        frames[(i, f)] = {"window": (wr, wi, we), "spectrum": (xr, xi, ex, xmax), "power": power, "S": total,
                          "F": floor_sum, "C": count, "floor": floor, "g": frame_scale(ex, floor_sum)}

    # One scale for the activation
    big_g, shift = activation_scale([frames[t]["spectrum"][2] for t in order], [frames[t]["F"] for t in order],
                                    log2m)

    # Zeroing and inverse frames
    for i in range(k):
        for f in range(per_phase):
            fr = frames[(i, f)]
            xr, xi, ex, _ = fr["spectrum"]
            zero = zero_mask(fr["power"], fr["F"], fr["C"], thr)
            kr = np.where(zero, 0, xr)
            ki = np.where(zero, 0, xi)
            fr["zeroed"] = zero
            fr["Z"] = int(zero.sum())
            fr["kept"] = (kr, ki, ex)
            fr["time"] = xm.fft(kr, ki, ex, inverse=True)

    # Pack passes
    out_i = np.zeros_like(qi)
    out_q = np.zeros_like(qq)
    for i in range(k):
        pi, pq = pack_phase([frames[(i, f)]["time"] for f in range(per_phase)], n, big_g)
        s = phase_samples(n, k, i, p)
        out_i[s] = pi
        out_q[s] = pq
    counts = {t: frames[t]["Z"] for t in frames}
    return {"qi": out_i, "qq": out_q, "words": capture_words(out_i, out_q, n, k, p), "G": big_g, "shift": shift,
            "zeroed": counts, "max_zeroed": max(counts.values()), "frames": frames, "order": order}


def excise_words(words, n, k, thr, p=1):
    """Same as excise() from capture words in the layout above."""
    qi, qq = unpack_capture(words, n, k, p)
    return excise(qi, qq, n, k, thr, p)


def check_thr(on, thr):
    """Rejection reason 16 when excision is on and thr is below its minimum, else 0."""
    return 16 if on and thr < THR_MIN else 0
