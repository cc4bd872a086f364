#!/usr/bin/env python3
"""Write the rising half of the excision window as a Verilog module."""
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

from case_rom import write_case_rom  # noqa: E402

ENTRIES = 512
SCALE = 1 << 15
WIDTH = 15


def table():
    return [math.floor(SCALE * math.sin(math.pi * (j + 0.5) / 2048) ** 2 + 0.5) for j in range(ENTRIES)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="rtl/excise/xt_excise_window_rom.v")
    args = parser.parse_args()
    write_case_rom(args.out, "rtl/excise/gen_window_table.py",
                   "T[j] = floor(2^15 * sin(pi*(j + 0.5)/2048)^2 + 0.5), j = 0..%d" % (ENTRIES - 1),
                   "xt_excise_window_rom", 9, WIDTH, table())
    print("wrote %s, %d entries" % (args.out, ENTRIES))


if __name__ == "__main__":
    main()
