#!/usr/bin/env python3
"""Writes the requantization table that the ingress testbench checks against."""
import argparse
from pathlib import Path


def requantize(x, shift):
    shift = min(shift, 4)
    r = x if shift == 0 else (x + (1 << (shift - 1))) >> shift
    return max(-7, min(7, r)), not -7 <= r <= 7


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="1")
    args, _ = parser.parse_known_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    saturated = 0
    for shift in range(8):
        for byte in range(256):
            x = byte - 256 if byte >= 128 else byte
            q, sat = requantize(x, shift)
            saturated += sat
            lines.append("%02x" % ((int(sat) << 4) | (q & 0xF)))
    (out / "requant.hex").write_text("\n".join(lines) + "\n")
    print("requantization table: 8 shifts x 256 values, %d saturated entries" % saturated)


if __name__ == "__main__":
    main()
