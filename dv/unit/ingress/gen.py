#!/usr/bin/env python3
"""Writes the requantization table, the model's capture layout and the restart cases that the ingress testbench checks against."""
import argparse
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import xt_ingress as xi  # noqa: E402

LAYOUT_SAMPLES = 200


def legal_sizes():
    """Every (log2 N, log2 K, log2 P) that a job may have."""
    for log2n in range(10, 14):
        for log2k in range(3):
            for log2p in range(3):
                if log2k + log2p <= 2 and log2n + log2k + log2p <= 14:
                    yield log2n, log2k, log2p


def layout_lines(rng):
    """Model lane, word and byte of the first, last, channel-end and random samples of every size."""
    lines = []
    for log2n, log2k, log2p in legal_sizes():
        n, k, p = 1 << log2n, 1 << log2k, 1 << log2p
        total = xi.capture_length(n, k, p)
        half, done = xi.capture_marks(n, k, p)
        picks = {0, half, half + 1, done} | {rng.randrange(total) for _ in range(LAYOUT_SAMPLES)}
        picks = sorted(picks)
        lane, address, byte = xi.capture_address(np.array(picks), n, k, p)
        for s, ln, ad, by in zip(picks, lane.tolist(), address.tolist(), byte.tolist()):
            lines.append("%d %d %d %d %d %d %d %d %d" % (log2n, log2k, log2p, s, ln, ad, by, half, done))
    return lines


RESTART_LINK = 2
RESTART_OTHER = 5
RESTART_LEAD = 4
RESTART_SECOND = 8
RESTART_TAIL = 12
ENDERS = ("tlast", "link", "idle")


def restart_beats(first_len, ender, ender_len):
    """Active, link and last of each beat of one case: a short slot of the armed link, its end,
    and a second slot of the link that begins first_len + ender_len beats after the first. The
    testbench drives the same beats, one per cycle."""
    beats = [(0, RESTART_OTHER, 0)] * RESTART_LEAD
    for n in range(first_len):
        beats.append((1, RESTART_LINK, int(ender == 0 and n == first_len - 1)))
    if ender == 2:
        beats += [(0, RESTART_OTHER, 0)] * ender_len
    else:
        beats += [(1, RESTART_OTHER, 0)] * ender_len
    for n in range(RESTART_SECOND):
        beats.append((1, RESTART_LINK, int(n == RESTART_SECOND - 1)))
    beats += [(0, RESTART_OTHER, 0)] * RESTART_TAIL
    return [np.array(column) for column in zip(*beats)]


def restart_lines():
    """Each case and the capture starts that the model gives for it, with the sequencer's answer
    to cap_start and with cap_arm held high."""
    lines = []
    for answer in (1, 0):
        for first_len in range(1, 4):
            for ender in range(len(ENDERS)):
                for ender_len in range(0 if ender == 0 else 1, 5):
                    active, link, last = restart_beats(first_len, ender, ender_len)
                    starts = xi.capture_starts(active, link, last, RESTART_LINK,
                                               xi.capture_length(1024, 1), bool(answer))
                    lines.append("%d %d %d %d %d" % (answer, first_len, ender, ender_len, len(starts)))
    return lines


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
    layout = layout_lines(random.Random(args.seed))
    (out / "layout.txt").write_text("%d\n" % len(layout) + "\n".join(layout) + "\n")
    print("capture layout of the model: %d samples over %d sizes" % (len(layout), len(list(legal_sizes()))))
    restarts = restart_lines()
    (out / "restart.txt").write_text("%d\n" % len(restarts) + "\n".join(restarts) + "\n")
    second_starts = sum(line.endswith(" 2") for line in restarts)
    print("restart cases: %d, %d of them with a second capture start" % (len(restarts), second_starts))


if __name__ == "__main__":
    main()
