#!/usr/bin/env python3
"""Stimulus and expected results for the peak search testbench."""
import argparse
import random
from pathlib import Path

KIND_X = 0
KIND_Y = 2


def power(re, im):
    return re * re + im * im


def expected(vals, log2n, excl, thr):
    """Spec model: first peak, block-rounded window, second peak, threshold."""
    n = 1 << log2n
    m = 2 * n
    b = log2n - 6
    blocks = 128
    rank = lambda p: (vals[p], -p)
    p0 = max(range(m), key=rank)
    lo = (p0 - excl) >> b
    hi = (p0 + excl) >> b
    span = hi - lo
    excluded = [span >= 127 or ((i - lo) % blocks) <= span for i in range(blocks)]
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


def component(rng, scale):
    return max(-32768, min(32767, int(rng.gauss(0, scale))))


def noise_frame(rng, m, scale):
    return [(component(rng, scale), component(rng, scale)) for _ in range(m)]


def set_power(points, pos, target):
    """Place a point whose power is close to target, and return its power."""
    re = min(32767, int(target ** 0.5))
    points[pos] = (re, 0)
    return re * re


def build_frame(rng, mode, log2n, index):
    n = 1 << log2n
    m = 2 * n
    b = log2n - 6
    bsize = 1 << b
    excl = rng.randrange(0, n)
    thr = rng.randrange(0, 1 << 16)
    points = noise_frame(rng, m, rng.choice([30, 300, 3000]))
    if mode == "random":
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
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    stim = []
    exp_lines = []
    count_y = 0
    for f in range(frames):
        log2n = sizes[f % len(sizes)]
        n = 1 << log2n
        points, excl, thr = build_frame(rng, mode, log2n, f)
        vals = [power(re, im) for re, im in points]
        kind = KIND_Y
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
        stim.append("F %x %x %x %x %x %032x" % (log2n, excl, thr, exp_val, gap, desc))
        for k in order:
            re0, im0 = points[k]
            re1, im1 = points[k + n]
            d0 = ((re0 & 0xFFFF) << 16) | (im0 & 0xFFFF)
            d1 = ((re1 & 0xFFFF) << 16) | (im1 & 0xFFFF)
            stim.append("%x %08x %08x" % (k, d0, d1))
        if kind == KIND_Y:
            count_y += 1
            p0, v0, s0, p1, v1, s1, total = expected(vals, log2n, excl, thr)
            exp_lines.append("%x %x %x %x %x %x %x %032x %x" % (p0, v0, int(s0), p1, v1, int(s1), total, desc, exp_val))
        print("frame %d: log2n %d kind %d order %s excl %d thr %d" % (f, log2n, kind, style, excl, thr))
    (out / "stim.txt").write_text("%x\n" % frames + "\n".join(stim) + "\n")
    (out / "expected.txt").write_text("%x\n" % count_y + "\n".join(exp_lines) + "\n")


if __name__ == "__main__":
    main()
