#!/usr/bin/env python3
"""Stimulus and expected results for the transform engine testbench."""
import argparse
import sys
from pathlib import Path

import numpy as np

TABLE_SIZE = 16384
FULL_SCALE = 32767
LOG2N_LSB = 5
INVERSE_BIT = 11


def twiddle_table():
    g = np.arange(TABLE_SIZE // 2)
    angle = 2.0 * np.pi * g / TABLE_SIZE
    wr = np.rint(FULL_SCALE * np.cos(angle)).astype(np.int64)
    wi = -np.rint(FULL_SCALE * np.sin(angle)).astype(np.int64)
    wr[0], wi[0] = 32768, 0
    wr[4096], wi[4096] = 0, -32768
    return wr, wi


TW_RE, TW_IM = twiddle_table()


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def engine_model(re, im, inverse):
    """Bit-exact transform as the unit specification defines it."""
    m = len(re)
    log2m = m.bit_length() - 1
    xr = np.array(im if inverse else re, dtype=np.int64)
    xi = np.array(re if inverse else im, dtype=np.int64)
    bound = int(np.sum(np.abs(xr)) + np.sum(np.abs(xi)))
    for s in range(1, log2m + 1):
        h = m >> s
        ar = xr.reshape(-1, 2, h)
        ai = xi.reshape(-1, 2, h)
        g = np.arange(h) * (TABLE_SIZE // (2 * h))
        wr, wi = TW_RE[g], TW_IM[g]
        sum_r = ar[:, 0, :] + ar[:, 1, :]
        sum_i = ai[:, 0, :] + ai[:, 1, :]
        dr = ar[:, 0, :] - ar[:, 1, :]
        di = ai[:, 0, :] - ai[:, 1, :]
        pr = (dr * wr - di * wi + (1 << 14)) >> 15
        pi = (dr * wi + di * wr + (1 << 14)) >> 15
        xr = np.stack([sum_r, pr], axis=1).reshape(-1)
        xi = np.stack([sum_i, pi], axis=1).reshape(-1)
    order = np.array([bit_reverse(k, log2m) for k in range(m)])
    xr, xi = xr[order], xi[order]
    shift = 0
    while bound + m > FULL_SCALE * (1 << shift):
        shift += 1
    if shift:
        xr = (xr + (1 << (shift - 1))) >> shift
        xi = (xi + (1 << (shift - 1))) >> shift
    assert np.all(np.abs(xr) <= FULL_SCALE) and np.all(np.abs(xi) <= FULL_SCALE)
    if inverse:
        xr, xi = xi, xr
    return xr, xi, shift, bound


def error_bound(shift, m, log2m, bound):
    return 0.75 * ((1 << shift) + m) + log2m * bound / 16384.0


def make_frame(kind, m, rng):
    n = np.arange(m)
    if kind == "random":
        re = rng.integers(-32768, 32768, m)
        im = rng.integers(-32768, 32768, m)
    elif kind == "fullscale":
        re = rng.choice([-32768, 32767], m)
        im = rng.choice([-32768, 32767], m)
    elif kind == "dc":
        re = np.full(m, -32768)
        im = np.full(m, -32768)
    elif kind == "tone":
        freq = rng.integers(0, m) + (rng.random() if rng.random() < 0.5 else 0.0)
        phase = rng.random() * 2 * np.pi
        re = np.rint(32767 * np.cos(2 * np.pi * freq * n / m + phase))
        im = np.rint(32767 * np.sin(2 * np.pi * freq * n / m + phase))
    elif kind == "impulse":
        re = np.zeros(m, dtype=np.int64)
        im = np.zeros(m, dtype=np.int64)
        spot = rng.integers(0, m)
        re[spot], im[spot] = 32767, -32768
    elif kind == "small":
        re = rng.integers(-8, 8, m)
        im = rng.integers(-8, 8, m)
    elif kind == "zero":
        re = np.zeros(m, dtype=np.int64)
        im = np.zeros(m, dtype=np.int64)
    else:
        raise SystemExit("unknown frame kind " + kind)
    return np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)


def pack(re, im):
    return ((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, extra = parser.parse_known_args()
    plus = {}
    for word in extra:
        if word.startswith("+") and "=" in word:
            key, value = word[1:].split("=", 1)
            plus[key] = value
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Choose the frame sequence
    plan = []
    mode = plus.get("MODE", "mixed")
    if mode == "mixed":
        log2m = int(plus["LOG2M"])
        kinds = plus.get("KINDS", "random,fullscale,tone,impulse,small,dc,zero").split(",")
        inverse_kinds = plus.get("INVERSE", "random,tone").split(",")
        for kind in kinds:
            plan.append((log2m, kind, False))
        for kind in inverse_kinds:
            if kind:
                plan.append((log2m, kind, True))
        gaps = [0 if i % 2 == 0 else int(rng.integers(1, 40)) for i in range(len(plan))]
    elif mode == "b2b":
        log2m = int(plus["LOG2M"])
        count = int(plus.get("FRAMES", "3"))
        plan = [(log2m, ["random", "tone", "random", "fullscale"][i % 4], i % 2 == 1) for i in range(count)]
        gaps = [0] * count
    elif mode == "sizes":
        sizes = [int(v) for v in plus["SIZES"].split(",")]
        plan = [(size, "random" if i % 3 else "tone", i % 2 == 1) for i, size in enumerate(sizes)]
        gaps = [0]
        for previous, current in zip(sizes, sizes[1:]):
            if current < previous:
                gaps.append(((1 << previous) - (1 << current)) // 2 + 6 * (previous - current))
            else:
                gaps.append(0)
    else:
        raise SystemExit("unknown mode " + mode)

    frames = []
    beats = []
    words = []
    refs = []
    results = []
    worst = 0.0
    for (log2m, kind, inverse), gap in zip(plan, gaps):
        m = 1 << log2m
        re, im = make_frame(kind, m, rng)
        desc = int.from_bytes(rng.bytes(16), "little")
        desc &= ~((0xF << LOG2N_LSB) | (1 << INVERSE_BIT))
        desc |= ((log2m - 1) << LOG2N_LSB) | (int(inverse) << INVERSE_BIT)
        exp_in = int(rng.integers(-128, 128))
        frames.append("%08x%02x%032x" % (gap, exp_in & 0xFF, desc))
        for t in range(m // 2):
            beats.append("%08x%08x" % (pack(re[t], im[t]), pack(re[t + m // 2], im[t + m // 2])))

        # Bit-exact model and floating-point reference
        out_re, out_im, shift, bound = engine_model(re, im, inverse)
        biggest = int(max(np.max(np.abs(out_re)), np.max(np.abs(out_im))))
        results.append("%02x%04x%02x%08x" % ((exp_in + shift) & 0xFF, biggest, shift, bound))
        for k in range(m):
            words.append("%08x" % pack(out_re[k], out_im[k]))
        x = re.astype(np.float64) + 1j * im.astype(np.float64)
        ref = np.fft.ifft(x) * m if inverse else np.fft.fft(x)
        for value in ref:
            refs.append("%016x%016x" % (int(round(value.real * 256)) & (2**64 - 1),
                                        int(round(value.imag * 256)) & (2**64 - 1)))

        # Check the model itself against the stated bound
        error = np.abs((out_re + 1j * out_im) * (1 << shift) - ref)
        limit = error_bound(shift, m, log2m, bound)
        worst = max(worst, float(np.max(error) / limit))
        if np.max(error) > limit:
            print("model exceeds the error bound on a %s frame" % kind)
            return 1
        print("frame %d: %d points, %s%s, gap %d, shift %d, max %d, error %.1f of %.1f" %
              (len(frames) - 1, m, kind, " inverse" if inverse else "", gap, shift, biggest,
               float(np.max(error)), limit))

    (out / "frames.hex").write_text("\n".join(frames) + "\n")
    (out / "beats.hex").write_text("\n".join(beats) + "\n")
    (out / "words.hex").write_text("\n".join(words) + "\n")
    (out / "refs.hex").write_text("\n".join(refs) + "\n")
    (out / "results.hex").write_text("\n".join(results) + "\n")
    (out / "count.hex").write_text("%08x\n%08x\n" % (len(frames), len(beats)))
    print("wrote %d frames, %d beats, worst error %.3f of the bound" % (len(frames), len(beats), worst))
    return 0


if __name__ == "__main__":
    sys.exit(main())
