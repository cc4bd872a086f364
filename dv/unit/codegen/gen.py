#!/usr/bin/env python3
"""Code generator and jump engine cases from the galois LFSR."""
import argparse
import random
from pathlib import Path

import galois
import numpy as np

WIDTH = 25
CHIPS = 512
DIRECT_LIMIT = 1 << 20
DEFAULT_TAPS = (1 << 2) | (1 << 16)
DEFAULT_DEGREE = 17
DEFAULT_INIT = 0x1FFFF
DEFAULT_LENGTH = 131071


class Code:
    """One code configuration, with its sequence from galois.FLFSR."""

    def __init__(self, taps, degree, init, length):
        self.taps = taps
        self.degree = degree
        self.init = init
        self.length = length
        # Feedback polynomial 1 + sum g_t x^t; galois shifts its state towards index 0 and
        # outputs the last element, so the state vector is a(D-1) .. a(0).
        degrees = [t for t in range(1, degree + 1) if (taps >> (t - 1)) & 1] + [0]
        self.feedback = galois.Poly.Degrees(degrees)
        self.start = [(init >> (degree - 1 - i)) & 1 for i in range(degree)]
        self.charpoly = self.lfsr().characteristic_poly
        self.head = [int(v) for v in self.lfsr().step(2 * degree)]
        self.direct = None
        if length + degree <= DIRECT_LIMIT:
            self.direct = np.array(self.lfsr().step(length + degree), dtype=np.uint8)

    def lfsr(self, state=None):
        vector = self.start if state is None else [state[self.degree - 1 - i] for i in range(self.degree)]
        return galois.FLFSR(self.feedback, state=vector)

    def cfg(self):
        return (self.length << 55) | (self.init << 30) | (self.degree << 25) | self.taps

    def window(self, m):
        """a(m) .. a(m+D-1) of the unwrapped LFSR sequence."""
        if self.direct is not None and m + self.degree <= len(self.direct):
            return [int(v) for v in self.direct[m:m + self.degree]]
        x = galois.Poly.Degrees([1])
        coeffs = pow(x, m, self.charpoly).coefficients(self.degree, order="asc")
        return [int(np.bitwise_xor.reduce([int(coeffs[i]) & self.head[k + i] for i in range(self.degree)]))
                for k in range(self.degree)]

    def chips(self, m, count):
        """c(m) .. c(m+count-1) with the wrap at the code length."""
        out = []
        position = m
        state = self.window(m)
        while len(out) < count:
            run = min(count - len(out), self.length - position)
            out += [int(v) for v in np.atleast_1d(self.lfsr(state).step(run))]
            position = 0
            state = [(self.init >> i) & 1 for i in range(self.degree)]
        return out


def recurrence(taps, degree, init, count):
    """The recurrence of the interface specification, written out directly."""
    a = [(init >> n) & 1 for n in range(degree)]
    for n in range(degree, count):
        value = 0
        for t in range(1, degree + 1):
            if (taps >> (t - 1)) & 1:
                value ^= a[n - t]
        a.append(value)
    return a


def check_mapping():
    """Assert the galois conventions against the recurrence on the default code."""
    code = Code(DEFAULT_TAPS, DEFAULT_DEGREE, DEFAULT_INIT, DEFAULT_LENGTH)
    assert str(code.feedback) == "x^17 + x^3 + 1", code.feedback
    direct = recurrence(DEFAULT_TAPS, DEFAULT_DEGREE, DEFAULT_INIT, 4000)
    assert [int(v) for v in code.direct[:4000]] == direct
    other = recurrence(0x1234B | (1 << 16), 17, 0x0ACE1, 3000)
    check = Code(0x1234B | (1 << 16), 17, 0x0ACE1, 2**24 + 5)
    assert [int(v) for v in check.lfsr().step(3000)] == other
    for m in (0, 1, 2, 16, 17, 100, 2999 - 17):
        assert check.window(m) == other[m:m + 17], m
    # The m-sequence of 1 + X^3 + X^17 has period 2^17 - 1
    assert code.window(131071) == code.window(0)
    print("galois mapping checked on the default code")


def random_code(rng, profile):
    degree = rng.randint(5, 25)
    taps = rng.getrandbits(degree - 1) | (1 << (degree - 1))
    init = rng.getrandbits(degree) or 1
    if profile == "short":
        length = rng.choice([1, 2, 3, 4, rng.randint(1, degree), rng.randint(degree, 3 * degree), rng.randint(5, 200)])
    elif profile == "long":
        length = rng.choice([(1 << 25) - 1, rng.randint(1 << 21, (1 << 25) - 1), rng.randint(1 << 21, 1 << 24)])
    else:
        length = rng.choice([rng.randint(1, 64), rng.randint(64, 5000), rng.randint(5000, 1 << 18),
                             (1 << degree) - 1 if degree <= 18 else rng.randint(1 << 17, 1 << 19)])
    return Code(taps, degree, init, length)


def phases(rng, length):
    full = (1 << WIDTH) - 1
    picks = [0, 1, length - 1, length - 2, length, length + 1, 2 * length - 1, full,
             rng.randint(0, length - 1), rng.getrandbits(WIDTH), rng.randint(0, min(full, 4 * length)),
             max(0, length - rng.randint(1, 40))]
    return [p & full for p in picks]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args, plusargs = parser.parse_known_args()
    options = dict(a[1:].split("=", 1) for a in plusargs if a.startswith("+") and "=" in a)
    profile = options.get("PROFILE", "mixed")
    codes_wanted = int(options.get("CODES", "8"))
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    check_mapping()
    if profile == "default":
        codes = [Code(DEFAULT_TAPS, DEFAULT_DEGREE, DEFAULT_INIT, DEFAULT_LENGTH)]
        codes.append(Code(DEFAULT_TAPS, DEFAULT_DEGREE, 0x00001, DEFAULT_LENGTH))
        codes.append(Code(DEFAULT_TAPS, DEFAULT_DEGREE, DEFAULT_INIT, 100000))
    else:
        codes = [random_code(rng, profile) for _ in range(codes_wanted)]

    lines = []
    chip_lines = []
    for code in codes:
        print("code D=%d taps=%07x init=%07x L=%d" % (code.degree, code.taps, code.init, code.length))
        for phase in phases(rng, code.length):
            m = phase % code.length
            state = sum(bit << i for i, bit in enumerate(code.window(m)))
            word = (code.cfg() << 75) | (phase << 50) | (m << 25) | state
            lines.append("%040x" % word)
            chip_lines += ["%x" % c for c in code.chips(m, CHIPS)]
    (out / "cases.hex").write_text("\n".join(lines) + "\n")
    (out / "chips.hex").write_text("\n".join(chip_lines) + "\n")
    (out / "count.hex").write_text("%x\n" % len(lines))
    print("wrote %d jump cases with %d chips each" % (len(lines), CHIPS))


if __name__ == "__main__":
    main()
