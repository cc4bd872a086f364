#!/usr/bin/env python3
"""Spectra, records, Y frame plan and expected products from the unit specification."""
import argparse
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import xt_model  # noqa: E402


def rnd(v, a):
    return v if a == 0 else (v + (1 << (a - 1))) >> a


def x_base(c, u, log2n, log2k, log2p):
    """Spectrum of term u = p*K + i of channel c: P = 1 keeps the phase map, P above 1 packs at max(N, 4096)."""
    if log2p == 0:
        return 0x2000 + u * (0x8000 >> log2k) + c * (0x4000 >> log2k)
    terms = 1 << (log2k + log2p)
    return 0x2000 + (c * terms + u) * max(1 << log2n, 4096)


def h_base(slot, n):
    return 0xE000 - (slot + 1) * max(n, 4096)


def product(xs, x_exps, x_maxes, h, h_exp, h_max):
    """Fused conjugate product of one point: xs are (re, im) per phase."""
    top = max(x_exps)
    align = [min(top - e, 16) for e in x_exps]
    zr = sum(rnd(x[0], a) for x, a in zip(xs, align))
    zi = sum(rnd(x[1], a) for x, a in zip(xs, align))
    pr = zr * h[0] + zi * h[1]
    pi = zi * h[0] - zr * h[1]
    bound = sum(rnd(m, a) for m, a in zip(x_maxes, align))
    shift = max(0, bound.bit_length() + h_max.bit_length() - 14)
    out = (rnd(pr, shift), rnd(pi, shift))
    for v in out:
        if not -32767 <= v <= 32767:
            raise SystemExit("product outside 16 bits: %d" % v)
    return out, (top + h_exp + shift) & 0xFF


def spectrum(rng, n, mode):
    if mode == "fullscale":
        points = [(rng.choice([-32768, 32767]), rng.choice([-32768, 32767])) for _ in range(2 * n)]
    else:
        amp = int(2 ** rng.uniform(3, 15)) - 1
        points = [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(2 * n)]
    peak = max(max(abs(a), abs(b)) for a, b in points)
    return points, peak


def word(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def make_desc(rng, chan, log2n, log2k, hbase):
    desc = rng.getrandbits(128)
    for low, width, value in [(0, 2, 2), (2, 1, chan), (5, 4, log2n), (9, 2, log2k), (11, 1, 1), (52, 16, hbase)]:
        desc &= ~(((1 << width) - 1) << low)
        desc |= value << low
    return desc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plusargs = parser.parse_known_args()
    opts = dict(a[1:].split("=", 1) for a in plusargs if a.startswith("+") and "=" in a)
    if "SPECWR" in opts:
        print("spectrum writer test, no cases needed")
        return
    log2n = int(opts.get("LOG2N", 8))
    log2k = int(opts.get("LOG2K", 0))
    log2p = int(opts.get("LOG2P", 0))
    mode = opts.get("MODE", "random")
    epochs = int(opts.get("EPOCHS", 2))
    frames = int(opts.get("FRAMES", 4))
    rng = random.Random(args.seed)
    n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
    terms = k * p
    if terms > 4 or n * terms > 16384:
        raise SystemExit("no such job: N %d K %d P %d" % (n, k, p))
    out = Path(args.out)
    print("product cases: N %d K %d P %d mode %s seed %d" % (n, k, p, mode, args.seed))

    store = {}
    plan = ["%d %d %d %d" % (log2n, log2k, log2p, epochs)]
    for epoch in range(epochs):
        # Spectra written in this epoch: every X at first, then a few
        specs = []
        for c in range(2):
            for u in range(terms):
                if epoch == 0 or rng.random() < 0.5:
                    specs.append((0, x_base(c, u, log2n, log2k, log2p)))
        for slot in range(2):
            if epoch == 0 or rng.random() < 0.5:
                specs.append((1, h_base(slot, n)))
        lines = []
        with open(out / ("mem_%d.hex" % epoch), "w") as handle:
            for kind, base in specs:
                points, peak = spectrum(rng, n, mode)
                exp = rng.randint(-4, 4) if mode == "fullscale" else rng.randint(-24, 12)
                store[base] = (points, exp, peak)
                for lane in range(2):
                    for offset in range(n):
                        handle.write("%08x\n" % word(*points[lane * n + offset]))
                lines.append("%d %04x %02x %04x" % (kind, base, exp & 0xFF, peak))
        # Y frames, back to back except every third
        ylines = []
        with open(out / ("expect_%d.hex" % epoch), "w") as handle:
            for f in range(frames):
                chan, slot = rng.randrange(2), rng.randrange(2)
                hb = h_base(slot, n)
                desc = make_desc(rng, chan, log2n, log2k, hb)
                gap = rng.randrange(1, 30) if f % 3 == 2 else 0
                xs = [store[x_base(chan, u, log2n, log2k, log2p)] for u in range(terms)]
                hpoints, hexp, hmax = store[hb]
                exp = None
                frame = []
                for t in range(n):
                    pair = []
                    for point in (t, t + n):
                        res, exp = product([x[0][point] for x in xs], [x[1] for x in xs], [x[2] for x in xs],
                                           hpoints[point], hexp, hmax)
                        pair.append(word(*res))
                        frame.append(res)
                    handle.write("%08x%08x\n" % tuple(pair))
                # Compare with the bit-exact model's fusion, word for word
                order = [point for t in range(n) for point in (t, t + n)]
                spectra = [(np.array([x[0][q][0] for q in order]), np.array([x[0][q][1] for q in order])) for x in xs]
                records = [(x[1], x[2]) for x in xs]
                h = (np.array([hpoints[q][0] for q in order]), np.array([hpoints[q][1] for q in order]))
                mre, mim, mexp = xt_model.xmul(spectra, records, h, (hexp, hmax))
                if [tuple(v) for v in frame] != list(zip(mre.tolist(), mim.tolist())) or mexp & 0xFF != exp:
                    raise SystemExit("frame %d differs from the bit-exact model" % f)
                ylines.append("%032x %d %02x" % (desc, gap, exp))
        plan.append("%d %d" % (len(lines), len(ylines)))
        plan += lines + ylines
    (out / "plan.txt").write_text("\n".join(plan) + "\n")


if __name__ == "__main__":
    main()
