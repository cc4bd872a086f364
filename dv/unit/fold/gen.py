#!/usr/bin/env python3
"""Folded replica frames from the galois LFSR."""
import argparse
import importlib.util
import random
from pathlib import Path

import numpy as np

# Reuse the code model of the code generator tests
_SPEC = importlib.util.spec_from_file_location("codegen_model", Path(__file__).resolve().parent.parent / "codegen" / "gen.py")
codegen_model = importlib.util.module_from_spec(_SPEC)
_SPEC.loader.exec_module(codegen_model)
Code = codegen_model.Code

KIND_H = 1


def code_chips(code, start, count):
    """c(start) .. c(start+count-1) as a NumPy array."""
    if code.direct is not None:
        index = (start + np.arange(count)) % code.length
        return code.direct[index].astype(np.int64)
    return np.array(code.chips(start % code.length, count), dtype=np.int64)


def fold(code, base, f, n):
    """r(t) = sum over j of chip values c(base + j*N + t), chip 0 -> +1, chip 1 -> -1."""
    total = np.zeros(n, dtype=np.int64)
    for j in range(f):
        total += 1 - 2 * code_chips(code, (base + j * n) % code.length, n)
    return total


def descriptor(rng, log2n, base):
    desc = rng.getrandbits(128)
    desc &= ~0x3 & ~(0xF << 5) & ~(((1 << 25) - 1) << 68)
    return desc | KIND_H | (log2n << 5) | (base << 68)


def bases(rng, code, f, n, frames, profile):
    length = code.length
    span = f * n
    picks = [0, length - 1, (length - span // 2) % length, (length - n + 7) % length, rng.randrange(length)]
    if profile == "wrap":
        picks += [(length - rng.randint(1, span)) % length for _ in range(frames)]
    picks += [rng.randrange(length) for _ in range(frames)]
    return picks[:frames]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plusargs = parser.parse_known_args()
    options = dict(a[1:].split("=", 1) for a in plusargs if a.startswith("+") and "=" in a)
    profile = options.get("PROFILE", "default")
    f = int(options.get("F", "10"))
    sizes = [int(v) for v in options.get("LOG2N", "12").split(",")]
    frames = int(options.get("FRAMES", "4"))
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    if profile == "default":
        code = Code(codegen_model.DEFAULT_TAPS, codegen_model.DEFAULT_DEGREE, codegen_model.DEFAULT_INIT,
                    codegen_model.DEFAULT_LENGTH)
    else:
        degree = rng.randint(5, 25)
        taps = rng.getrandbits(degree - 1) | (1 << (degree - 1))
        init = rng.getrandbits(degree) or 1
        length = int(options.get("LENGTH", "0")) or rng.randint(1 << 12, 1 << 18)
        code = Code(taps, degree, init, length)
    print("fold model: D=%d taps=%07x init=%07x L=%d F=%d log2N=%s frames=%d"
          % (code.degree, code.taps, code.init, code.length, f, sizes, frames))

    desc_lines = []
    value_lines = []
    crossing = 0
    for index, base in enumerate(bases(rng, code, f, 1 << max(sizes), frames, profile)):
        log2n = sizes[index % len(sizes)]
        n = 1 << log2n
        base %= code.length
        if base + f * n > code.length:
            crossing += 1
        values = fold(code, base, f, n)
        assert np.all(np.abs(values) <= f)
        desc_lines.append("%032x" % descriptor(rng, log2n, base))
        value_lines += ["%04x" % (int(v) & 0xFFFF) for v in values]
        print("frame %d: N=%d p=%d" % (index, n, base))
    if code.length % (f * (1 << sizes[0])) == 0:
        print("warning: L is divisible by F*N")
    print("%d of %d frames cross the end of the code" % (crossing, len(desc_lines)))
    assert crossing > 0 or profile != "wrap", "no frame crosses the end of the code"
    (out / "setup.hex").write_text("%020x\n%x\n%x\n" % (code.cfg(), f, len(desc_lines)))
    (out / "descs.hex").write_text("\n".join(desc_lines) + "\n")
    (out / "values.hex").write_text("\n".join(value_lines) + "\n")


if __name__ == "__main__":
    main()
