#!/usr/bin/env python3
"""Capture, frame plan and expected wipe outputs from the unit specification."""
import argparse
import math
import random
from pathlib import Path

MASK32 = (1 << 32) - 1
LANE_WORDS = 8192
TABLE = [math.floor(32767 * math.sin(2 * math.pi * (n + 0.5) / 1024) + 0.5) for n in range(256)]


def cos_sin(phase):
    p = phase >> 22
    q, n = p >> 8, p & 255
    direct, mirror = TABLE[n], TABLE[255 - n]
    return {0: (mirror, direct), 1: (-direct, mirror), 2: (-mirror, -direct), 3: (direct, -mirror)}[q]


def rotate(sample, phase):
    re, im = sample
    c, s = cos_sin(phase)
    yi = re * c + im * s
    yq = im * c - re * s
    return (yi + 8) >> 4, (yq + 8) >> 4


def word(di, dq):
    return ((di & 0xFFFF) << 16) | (dq & 0xFFFF)


def check_accuracy(sample, phase, out, stats):
    angle = -2 * math.pi * phase / 2 ** 32
    exact = complex(*sample) * complex(math.cos(angle), math.sin(angle))
    err = max(abs(out[0] * 2 ** -11 - exact.real), abs(out[1] * 2 ** -11 - exact.imag))
    bound = 0.0035 * abs(complex(*sample)) + 0.0006
    stats["max"] = max(stats["max"], err)
    if err > bound:
        raise SystemExit("model outside the stated error bound: sample %s phase %d error %g" % (sample, phase, err))


KIND_X, KIND_E = 0, 3


def make_desc(rng, kind, chan, phase, window, frame, log2n, log2k, fcw):
    """Descriptor with random bits in every field the wipe does not read."""
    desc = rng.getrandbits(128)
    fields = [(0, 2, kind), (3, 2, phase), (5, 4, log2n), (9, 2, log2k), (93, 32, fcw)]
    if kind == KIND_X:
        fields += [(2, 1, chan), (52, 2, window)]
    else:
        fields += [(12, 4, frame)]
    for low, width, value in fields:
        desc &= ~(((1 << width) - 1) << low)
        desc |= (value & ((1 << width) - 1)) << low
    return desc


def layout(s, n, k, p):
    """Lane, lane word address and byte of capture sample s in the capture layout."""
    span = (p + 1) * n * k
    c, i, m = s // span, s % k, (s % span) // k
    b = m // n
    return b & 1, c * 0x1000 + (b >> 1) * (n * k // 4) + i * (n // 4) + (m % n) // 4, m % 4


def frame_plan(rng, kinds, nframes, n, k, p):
    """Frames as (kind, chan, phase, window, frame): every case of the kind first, then random."""
    every_x = [(KIND_X, c, i, w, 0) for c in range(2) for i in range(k) for w in range(p)]
    every_e = [(KIND_E, 0, i, 0, f) for i in range(k) for f in range(2 * p + 1)]
    pool = {"x": every_x, "e": every_e, "mix": every_x + every_e}[kinds]
    rng.shuffle(pool)
    plan = pool[:nframes]
    while len(plan) < nframes:
        plan.append(rng.choice(pool))
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plusargs = parser.parse_known_args()
    opts = dict(a[1:].split("=", 1) for a in plusargs if a.startswith("+") and "=" in a)
    log2n = int(opts.get("LOG2N", 10))
    log2k = int(opts.get("LOG2K", 0))
    log2p = int(opts.get("LOG2P", 0))
    kinds = opts.get("KINDS", "x")
    nframes = int(opts.get("FRAMES", 6))
    flush_frame = int(opts.get("FLUSH", -1))
    rng = random.Random(args.seed)
    n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
    if k * p > 4 or n * k * p > 16384:
        raise SystemExit("N %d K %d P %d is not a legal job" % (n, k, p))
    out = Path(args.out)
    print("wipe cases: N %d K %d P %d, %d frames of kind %s, seed %d" % (n, k, p, nframes, kinds, args.seed))

    # Capture samples and their memory image
    total = 2 * (p + 1) * n * k
    samples = [(rng.randint(-8, 7), rng.randint(-8, 7)) for _ in range(total)]
    mem = [[rng.getrandbits(32) for _ in range(LANE_WORDS)] for _ in range(2)]
    for s, (re, im) in enumerate(samples):
        lane, addr, byte = layout(s, n, k, p)
        value = ((im & 15) << 4) | (re & 15)
        mem[lane][addr] = (mem[lane][addr] & ~(0xFF << (8 * byte))) | (value << (8 * byte))
    with open(out / "capture.hex", "w") as handle:
        for lane in range(2):
            for w in mem[lane]:
                handle.write("%08x\n" % w)

    # Frames: NCO words of zero, negative, large and random values
    fcws = [0, MASK32, 0x80000000, 0x7FFFFFFF, (-123457) & MASK32, rng.getrandbits(32)]
    while len(fcws) < nframes:
        fcws.append(rng.getrandbits(32))
    stats = {"max": 0.0}
    plan = []
    # A frame's beat t reads positions q and q + N of the phase's 2(P+1)N samples, channel 1 first
    with open(out / "expect_fr.hex", "w") as handle:
        for f, (kind, chan, phase, window, frame) in enumerate(frame_plan(rng, kinds, nframes, n, k, p)):
            fcw = fcws[f]
            gap = 0 if f % 2 == 0 else rng.randrange(1, 40)
            plan.append((make_desc(rng, kind, chan, phase, window, frame, log2n, log2k, fcw), gap))
            first = (chan * (p + 1) + window) * n if kind == KIND_X else frame * n
            for t in range(n):
                pair = []
                for q in (first + t, first + t + n):
                    s = q * k + phase
                    ph = (s * fcw) & MASK32
                    res = rotate(samples[s], ph)
                    check_accuracy(samples[s], ph, res, stats)
                    pair.append(word(*res))
                handle.write("%08x%08x\n" % tuple(pair))

    # Verify stream
    vfcw = rng.getrandbits(32)
    with open(out / "expect_vs.hex", "w") as handle:
        for u in range(total // 2):
            pair = []
            for s in (2 * u, 2 * u + 1):
                ph = (s * vfcw) & MASK32
                res = rotate(samples[s], ph)
                check_accuracy(samples[s], ph, res, stats)
                pair.append(word(*res))
            handle.write("%08x%08x\n" % tuple(pair))

    with open(out / "plan.txt", "w") as handle:
        handle.write("%d %d %d %d %08x %d\n" % (nframes, log2n, log2k, log2p, vfcw, flush_frame))
        for desc, gap in plan:
            handle.write("%032x %d\n" % (desc, gap))
    print("largest model error against the exact rotation: %.5f" % stats["max"])


if __name__ == "__main__":
    main()
