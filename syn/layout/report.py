#!/usr/bin/env python3
"""Layout results by unit."""

import argparse
import pathlib
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def unit_reports(build, unit):
    return build / unit / "reports" / "asap7" / unit / "base"


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if words[0] in ("cells", "macros", "physical_cells", "unrouted_nets"):
                figures[words[0]] = int(words[1])
            elif words[0] in ("cell_area", "macro_area"):
                figures[words[0]] = float(words[1])
            elif words[0] == "slack" and words[1] in CORNERS and words[2] in CHECKS:
                figures[(words[1], words[2])] = (float(words[3]), int(words[4]))
            else:
                raise ValueError
        except (IndexError, ValueError):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    needed = ["cells", "cell_area", "macros", "macro_area", "unrouted_nets"]
    needed += [(corner, check) for corner in CORNERS for check in CHECKS]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no figure {key}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type"):
            count += 1
        elif not line.startswith((" ", "\t")) and line.strip():
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def unit_row(build, unit):
    reports = unit_reports(build, unit)
    figures = read_figures(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    slacks = [figures[(corner, check)][0] for corner in CORNERS for check in CHECKS]
    passed = drc == 0 and figures["unrouted_nets"] == 0 and min(slacks) >= 0
    row = [
        unit,
        str(figures["cells"]),
        f"{figures['cell_area'] + figures['macro_area']:.1f}",
        str(figures["macros"]),
    ]
    row += [f"{slack:.1f}" for slack in slacks]
    row += [str(drc), str(figures["unrouted_nets"]), "pass" if passed else "miss"]
    return row, passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/pnr", help="layout build folder")
    parser.add_argument("units", nargs="+", help="units to report")
    args = parser.parse_args()
    build = pathlib.Path(args.build)

    header = ["unit", "cells", "area_um2", "macros"]
    header += [f"{corner}_{check}_ps" for corner in CORNERS for check in CHECKS]
    header += ["drc", "unrouted", "result"]
    rows = []
    errors = []
    misses = []
    for unit in args.units:
        try:
            row, passed = unit_row(build, unit)
        except ReportError as error:
            errors.append(str(error))
            rows.append([unit] + ["-"] * (len(header) - 2) + ["error"])
            continue
        rows.append(row)
        if not passed:
            misses.append(unit)

    # Print the table
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))

    for error in errors:
        print(f"report: {error}", file=sys.stderr)
    if misses:
        print(f"report: missed: {' '.join(misses)}", file=sys.stderr)
    if errors or misses:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
