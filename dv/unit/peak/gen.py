#!/usr/bin/env python3
"""Stimulus and expected results for the peak search testbench."""
import argparse
import random
from math import isqrt
from pathlib import Path

KIND_X = 0
KIND_Y = 2

# Flush plan of the flush mode, the stage that holds the last beat when the
# flush is sampled (None keeps the frame), repeated over the frames
FLUSH_PLAN = [3, None, 3, 0, 1, None, 2, 3, 4, 5, None, 3]
NO_FLUSH = 0xFF


def power(re, im):
    return re * re + im * im


def expected(vals, log2n, excl, thr, log2_blocks=7):
    """Spec model: first peak, block-rounded window, second peak, threshold."""
    n = 1 << log2n
    m = 2 * n
    b = log2n + 1 - log2_blocks
    blocks = 1 << log2_blocks
    rank = lambda p: (vals[p], -p)
    p0 = max(range(m), key=rank)
    lo = (p0 - excl) >> b
    hi = (p0 + excl) >> b
    span = hi - lo
    excluded = [span >= blocks - 1 or ((i - lo) % blocks) <= span for i in range(blocks)]
    outside = [p for p in range(m) if not excluded[p >> b]]
    total = sum(vals)
    rhs = thr * total

    def passes(v):
        return (v << (log2n + 9)) >= rhs

    if outside:
        p1 = max(outside, key=rank)
        v1 = vals[p1]
        pass1 = passes(v1)
    else:
        p1, v1, pass1 = 0, 0, False
    return p0, vals[p0], passes(vals[p0]), p1, v1, pass1, total


def check_boundary(vals, log2n, excl, thr, index, log2_blocks):
    """Confirm that the boundary peak is kept and sits at the intended distance from the threshold."""
    p0, v0, s0, p1, v1, s1, total = expected(vals, log2n, excl, thr, log2_blocks)
    which = 1 if (index // 3) % 2 == 1 else 0
    value, flag = (v1, s1) if which else (v0, s0)
    delta = thr * total - (value << (log2n + 9))
    if delta != (-1, 0, 1)[index % 3]:
        raise SystemExit("frame %d: boundary peak %d off by %d" % (index, which, delta))
    print("frame %d: peak %d of power %d, T*S - v*2^(log2N+9) = %+d, pass %d" % (index, which, value, delta, flag))


def component(rng, scale):
    return max(-32768, min(32767, int(rng.gauss(0, scale))))


def noise_frame(rng, m, scale):
    return [(component(rng, scale), component(rng, scale)) for _ in range(m)]


def set_power(points, pos, target):
    """Place a point whose power is close to target, and return its power."""
    re = min(32767, int(target ** 0.5))
    points[pos] = (re, 0)
    return re * re


PRIMES_1MOD4 = [p for p in range(5, 65536, 4) if all(p % q for q in range(3, int(p ** 0.5) + 1, 2))]


def find_power(rng, low, high, modulus, residue):
    """A point (re, im) with low <= re^2 + im^2 < high and power = residue mod modulus."""
    for _ in range(64):
        im = rng.randrange(0, 6000)
        start = rng.randrange(int(low ** 0.5) + 1, int(high ** 0.5))
        for re in range(start, min(32768, start + 3 * modulus)):
            v = re * re + im * im
            if v >= high:
                break
            if v >= low and v % modulus == residue:
                return re, im
    raise SystemExit("no point of residue %d mod %d" % (residue, modulus))


def fill_sum(rng, points, free, target, cap):
    """Give the free positions powers below cap that add up to target exactly."""
    spare = free[-16:]
    noise = free[:-16]
    mean = 0.97 * target / max(1, len(noise))
    sigma = (mean / 2.0) ** 0.5
    total = 0
    for pos in noise:
        while True:
            re, im = int(rng.gauss(0, sigma)), int(rng.gauss(0, sigma))
            if re * re + im * im < cap:
                break
        points[pos] = (re, im)
        total += re * re + im * im
    rest = target - total
    if rest < 0:
        return False
    # Raise noise points toward the cap, then close the gap with squares on the spare points
    order = list(noise)
    rng.shuffle(order)
    for pos in order:
        if rest < cap:
            break
        re, im = points[pos]
        power = re * re + im * im
        want = power + min(rest, cap - 1 - power)
        new_re = isqrt(max(0, want - im * im))
        if new_re > 32767:
            continue
        rest -= new_re * new_re + im * im - power
        points[pos] = (new_re, im)
    for pos in spare:
        a = isqrt(min(rest, cap - 1))
        points[pos] = (a, 0)
        rest -= a * a
    return rest == 0


def boundary_frame(rng, log2n, index, log2_blocks):
    """A frame whose first or second peak sits exactly at, one below or one above the threshold product.

    With T odd, the peak power v is chosen so that v * 2^(log2N + 9) + delta is a
    multiple of T, and the other points are filled so that the frame sum S makes
    T * S - v * 2^(log2N + 9) equal delta (-1, 0 or +1).
    """
    n = 1 << log2n
    m = 2 * n
    bsize = m >> log2_blocks
    delta = (-1, 0, 1)[index % 3]
    second = (index // 3) % 2 == 1
    shift = log2n + 9
    while True:
        if delta == 0:
            # T = 2^e * t with t a prime of the form 4j + 1 (or 1), so that t can divide a sum of two squares
            e = rng.randrange(0, 16)
            choices = [t for t in PRIMES_1MOD4 if 4097 <= t << e <= 65535] + ([1] if 4097 <= 1 << e else [])
            if not choices:
                continue
            odd = rng.choice(choices)
            thr = odd << e
            modulus, residue = odd, 0
        else:
            thr = rng.randrange(4097, 65536) | 1
            # v * 2^shift = -delta mod T
            modulus, residue = thr, (-delta * pow(1 << shift, -1, thr)) % thr
        re, im = find_power(rng, 1 << 28, 1 << 30, modulus, residue)
        v = re * re + im * im
        total = (v * (1 << shift) + delta) // thr
        assert thr * total - v * (1 << shift) == delta
        points = [(0, 0)] * m
        p0 = rng.randrange(m)
        p1 = (p0 + n) % m
        if second:
            points[p1] = (re, im)
            top = (min(32767, re + 3000), im)
            points[p0] = top
            rest = total - v - power(*top)
        else:
            points[p0] = (re, im)
            other = (re // 2, im // 2)
            points[p1] = other
            rest = total - v - power(*other)
        free = [p for p in range(m) if p not in (p0, p1)]
        rng.shuffle(free)
        if rest > 0 and fill_sum(rng, points, free, rest, v // 4):
            break
    excl = rng.choice([0, 1, bsize, n - 2 * bsize, rng.randrange(n - 2 * bsize)])
    return points, excl, thr, (p1 if second else p0, delta)


def build_frame(rng, mode, log2n, index, log2_blocks):
    n = 1 << log2n
    m = 2 * n
    b = log2n + 1 - log2_blocks
    bsize = 1 << b
    excl = rng.randrange(0, n)
    thr = rng.randrange(0, 1 << 16)
    points = noise_frame(rng, m, rng.choice([30, 300, 3000]))
    if mode in ("random", "flush"):
        if rng.random() < 0.5:
            delay = rng.randrange(m)
            points[delay] = (20000, -15000)
            points[(delay + n) % m] = (rng.randrange(10000, 20000), 9000)
        if rng.random() < 0.3:
            excl = rng.choice([0, 1, bsize - 1, bsize, n - 1])
    elif mode == "adversarial":
        excl = rng.choice([0, 1, 3, bsize - 1, bsize, bsize + 1, 5 * bsize + 3, n - bsize, n - 1])
        p0 = rng.choice([0, 1, bsize - 1, m - 1, m - bsize, n, n - 1, rng.randrange(m)])
        points = noise_frame(rng, m, 200)
        top = set_power(points, p0, 30000 * 30000)
        # Large values just inside the window, on both sides and across the wrap
        for dist in range(1, excl + 1):
            for sign in (1, -1):
                if rng.random() < 0.7:
                    level = top - rng.randrange(1, 5000)
                    set_power(points, (p0 + sign * dist) % m, level)
        # Lower values just outside the window and in partly covered blocks
        for dist in range(excl + 1, excl + 2 * bsize + 2):
            for sign in (1, -1):
                if rng.random() < 0.5:
                    set_power(points, (p0 + sign * dist) % m, rng.randrange(1 << 20, 1 << 28))
        set_power(points, p0, 30000 * 30000)
    elif mode == "threshold":
        points = noise_frame(rng, m, 2000)
        p0 = rng.randrange(m)
        points[p0] = (12000, 5000)
        p1 = (p0 + n) % m
        points[p1] = (7000, 3000)
        excl = rng.choice([0, 100])
        vals = [power(re, im) for re, im in points]
        total = sum(vals)
        # Threshold at, just above and just below the exact boundary of a peak
        target = vals[rng.choice([p0, p1])] << (log2n + 9)
        exact = target // total
        thr = max(0, min(65535, exact + rng.choice([-1, 0, 0, 1])))
        if index % 4 == 0:
            thr = 0
    elif mode == "ties":
        level = rng.choice([0, 1, 5, 100])
        points = [(level, 0)] * m
        for _ in range(rng.randrange(0, 8)):
            points[rng.randrange(m)] = (level + 1, 0)
        if rng.random() < 0.5:
            points = [(rng.choice([0, 3]), rng.choice([0, 4])) for _ in range(m)]
        excl = rng.choice([0, 1, bsize, n - 1, rng.randrange(n)])
        thr = rng.choice([0, 256, 512, 65535])
    elif mode == "boundary":
        points, excl, thr, _ = boundary_frame(rng, log2n, index, log2_blocks)
    return points, excl, thr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plus = parser.parse_known_args()
    opts = dict(a[1:].split("=", 1) for a in plus if a.startswith("+") and "=" in a)
    mode = opts.get("MODE", "random")
    sizes = [int(x) for x in opts.get("LOG2N", "10").split(",")]
    frames = int(opts.get("FRAMES", "6"))
    # Blocks per frame of the exclusion window, log2, as set in the design
    log2_blocks = int(opts.get("LOG2_BLOCKS", "7"))
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    stim = []
    exp_lines = []
    count_y = 0
    for f in range(frames):
        log2n = sizes[f % len(sizes)]
        n = 1 << log2n
        points, excl, thr = build_frame(rng, mode, log2n, f, log2_blocks)
        vals = [power(re, im) for re, im in points]
        kind = KIND_Y
        flush = FLUSH_PLAN[f % len(FLUSH_PLAN)] if mode == "flush" else None
        if mode == "boundary":
            check_boundary(vals, log2n, excl, thr, f, log2_blocks)
        if mode == "random" and rng.random() < 0.2:
            kind = KIND_X
        order = list(range(n))
        style = rng.choice(["bitrev", "random", "random", "natural", "reverse"])
        if style == "bitrev":
            order = [int(format(j, "0%db" % log2n)[::-1], 2) for j in range(n)]
        elif style == "random":
            rng.shuffle(order)
        elif style == "reverse":
            order.reverse()
        gap = rng.choice([0, 0, 0, 3, 200])
        exp_val = rng.randrange(-20, 20) & 0xFF
        desc = (kind | (log2n << 5) | (rng.randrange(1 << 16) << 12) | (rng.randrange(256) << 28)
                | (rng.randrange(8) << 125))
        stim.append("F %x %x %x %x %x %032x %x" % (log2n, excl, thr, exp_val, gap, desc,
                                                   NO_FLUSH if flush is None else flush))
        for k in order:
            re0, im0 = points[k]
            re1, im1 = points[k + n]
            d0 = ((re0 & 0xFFFF) << 16) | (im0 & 0xFFFF)
            d1 = ((re1 & 0xFFFF) << 16) | (im1 & 0xFFFF)
            stim.append("%x %08x %08x" % (k, d0, d1))
        # A flushed frame gives no result
        if kind == KIND_Y and flush is None:
            count_y += 1
            p0, v0, s0, p1, v1, s1, total = expected(vals, log2n, excl, thr, log2_blocks)
            exp_lines.append("%x %x %x %x %x %x %x %032x %x" % (p0, v0, int(s0), p1, v1, int(s1), total, desc, exp_val))
        print("frame %d: log2n %d kind %d order %s excl %d thr %d%s" %
              (f, log2n, kind, style, excl, thr, "" if flush is None else " flush at stage %d" % flush))
    (out / "stim.txt").write_text("%x\n" % frames + "\n".join(stim) + "\n")
    (out / "expected.txt").write_text("%x\n" % count_y + "\n".join(exp_lines) + "\n")


if __name__ == "__main__":
    main()
