#!/usr/bin/env python3
"""Write the quarter-wave sine table of the wipe NCO as a Verilog module."""
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

from case_rom import write_case_rom  # noqa: E402

ENTRIES = 256
AMPLITUDE = 32767
WIDTH = 15


def table():
    return [math.floor(AMPLITUDE * math.sin(2 * math.pi * (n + 0.5) / (4 * ENTRIES)) + 0.5)
            for n in range(ENTRIES)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="rtl/wipe/xt_wipe_sine.v")
    args = parser.parse_args()
    write_case_rom(args.out, "rtl/wipe/gen_sine_table.py",
                   "T[n] = floor(%d * sin(2*pi*(n + 0.5)/%d) + 0.5), n = 0..%d" % (AMPLITUDE, 4 * ENTRIES, ENTRIES - 1),
                   "xt_wipe_sine", 8, WIDTH, table())


if __name__ == "__main__":
    main()
