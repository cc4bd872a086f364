#!/usr/bin/env python3
"""Code and cover point coverage report"""
import argparse
import collections
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
OUT = ROOT / "build" / "coverage"
RUNS = ROOT / "build" / "runs" / "verilator"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
BUILD_CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"
TARGET = 90.0
KINDS = ("line", "branch")

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import discover  # noqa: E402


def parse_record(text):
    body, count = text.rsplit("' ", 1)
    fields = {}
    for item in body[len("C '"):].split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(count)


def read_points(path):
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("C '"):
            points.append(parse_record(text))
    return points


def read_exclusions(path):
    rules = []
    if not path.exists():
        return rules
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or ":" not in words[0]:
            sys.exit("%s:%d: expected 'file:line kind reason'" % (path.name, number))
        name, line = words[0].rsplit(":", 1)
        rules.append({"file": name, "line": line, "kind": words[1], "reason": words[2],
                      "where": "%s:%d" % (path.name, number), "used": 0})
    return rules


def excluded(rules, key):
    name, line, kind, comment = key[:4]
    for rule in rules:
        if rule["file"] == name and rule["line"] in ("*", line) and rule["kind"] in ("*", comment, kind):
            rule["used"] += 1
            return True
    return False


def check_build_config(rules):
    # Every file the coverage build drops needs a whole-file exclusion with its reason
    whole = {rule["file"] for rule in rules if rule["line"] == "*"}
    dropped = []
    for text in BUILD_CONFIG.read_text().splitlines():
        words = text.split()
        if words[:2] == ["coverage_off", "-file"] and len(words) == 3:
            dropped.append(words[2].strip('"'))
    for name in dropped:
        if name not in whole:
            sys.exit("%s drops %s without a reason in %s" % (BUILD_CONFIG.name, name, EXCLUSIONS.name))
    for name in whole - set(dropped):
        sys.exit("%s excludes all of %s but %s still builds it" % (EXCLUSIONS.name, name, BUILD_CONFIG.name))
    return dropped


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def merge(files):
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    print("merging %d coverage files into %s" % (len(files), merged.relative_to(ROOT)), flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   cwd=ROOT, check=True)
    return merged


def code_points(points):
    # Fold instances and parameter sets of one source point together
    folded = collections.OrderedDict()
    ordinal = collections.Counter()
    for fields, count in sorted(points, key=lambda p: (p[0].get("h", ""), int(p[0].get("n", 0)))):
        if fields.get("t") not in KINDS or not fields.get("f", "").startswith("rtl/"):
            continue
        base = (fields["f"], fields["l"], fields["t"], fields.get("o", ""))
        index = ordinal[base + (fields.get("h", ""), fields.get("page", ""))]
        ordinal[base + (fields.get("h", ""), fields.get("page", ""))] += 1
        key = base + (index,)
        entry = folded.setdefault(key, {"count": 0, "span": fields.get("S", fields["l"])})
        entry["count"] += count
    return folded


def write_rtl_data(points, path):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            if fields.get("f", "").startswith("rtl/"):
                body = "".join("\x01%s\x02%s" % item for item in fields.items())
                handle.write("C '%s' %d\n" % (body, count))


def summarise(folded, rules):
    table = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    missed = []
    skipped = []
    for key, entry in folded.items():
        name, line, kind, comment = key[:4]
        if excluded(rules, key):
            skipped.append(key)
            continue
        for scope in (("unit", unit_of(name)), ("file", name), ("total", "")):
            table[scope][kind][1] += 1
            if entry["count"]:
                table[scope][kind][0] += 1
        if not entry["count"]:
            missed.append((name, int(line), kind, comment, entry["span"]))
    return table, sorted(missed), skipped


def cover_points(points):
    hits = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") in KINDS or fields.get("t") == "toggle":
            continue
        where = "%s:%s" % (fields.get("f", "?"), fields.get("l", "?"))
        if fields.get("t") == "covergroup":
            label = fields.get("h", "").replace("__vlAnonCG_", "")
        else:
            label = "cover property " + fields.get("o", "")
        key = (where, label)
        hits[key] = hits.get(key, 0) + count
    return hits


def row(label, counts):
    cells = [label]
    for kind in KINDS:
        hit, total = counts[kind]
        mark = "" if percent(hit, total) >= TARGET else " *"
        cells.append("%5d/%-5d %6.1f%%%s" % (hit, total, percent(hit, total), mark))
    return "%-34s %-22s %-22s" % tuple(cells)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="", help="regex on test names, as for the runner")
    parser.add_argument("--uncovered", type=int, default=40,
                        help="uncovered points listed per unit below target on the console")
    parser.add_argument("--strict", action="store_true", help="exit 1 when a unit is below target")
    args = parser.parse_args()

    # Collect the per-test data of the listed tests
    files, absent = [], []
    for test in discover(args.filter):
        data = RUNS / test["name"] / "coverage.dat"
        (files if data.exists() else absent).append(data if data.exists() else test["name"])
    for name in absent:
        print("no coverage data for %s" % name, flush=True)
    if not files:
        print("no coverage data found, run: python3 dv/run_tests.py --sim verilator --coverage")
        return 1
    merged = merge(files)
    points = read_points(merged)

    # Annotate the RTL sources
    rtl_data = OUT / "rtl.dat"
    write_rtl_data(points, rtl_data)
    annotated = OUT / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", str(rtl_data)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(OUT / "rtl.info"), str(rtl_data)],
                   cwd=ROOT, check=True)
    print("annotated sources in %s" % annotated.relative_to(ROOT), flush=True)

    # Count line and branch points per unit and file
    rules = read_exclusions(EXCLUSIONS)
    dropped = check_build_config(rules)
    table, missed, skipped = summarise(code_points(points), rules)
    lines = ["Coverage of rtl/ over %d test runs (%d without data)" % (len(files), len(absent)),
             "line = block, case item and else-if arm points, branch = if/else and ?: arm points, "
             "one point per source location over every instance",
             "", "%-34s %-22s %-22s" % ("unit", "line", "branch")]
    units = sorted(scope[1] for scope in table if scope[0] == "unit")
    for unit in units:
        lines.append(row(unit, table[("unit", unit)]))
    lines.append(row("total", table[("total", "")]))
    lines += ["", "%-34s %-22s %-22s" % ("file", "line", "branch")]
    for name in sorted(scope[1] for scope in table if scope[0] == "file"):
        lines.append(row(name, table[("file", name)]))
    lines += ["", "* below the %.0f%% target" % TARGET,
              "%d points excluded by %d rules in %s" % (len(skipped), len(rules),
                                                        EXCLUSIONS.relative_to(ROOT))]
    for name in dropped:
        lines.append("%s left out of the coverage build (see %s)" % (name, EXCLUSIONS.relative_to(ROOT)))
    for rule in rules:
        if not rule["used"] and rule["line"] != "*":
            lines.append("exclusion %s matches no point: %s:%s %s" % (rule["where"], rule["file"],
                                                                     rule["line"], rule["kind"]))

    # List the cover points of the test plan
    lines += ["", "Cover points (cover property and covergroup bins, hits over all runs)"]
    covers = cover_points(points)
    for (where, label), count in covers.items():
        lines.append("%8d  %s  %s%s" % (count, where, label, "" if count else "  NOT HIT"))
    if not covers:
        lines.append("none recorded")
    report = "\n".join(lines) + "\n"
    (OUT / "summary.txt").write_text(report)

    # Write every uncovered point
    below = [u for u in units if any(percent(*table[("unit", u)][k]) < TARGET for k in KINDS)]
    detail = ["%s:%d %s %s (lines %s)" % item for item in missed]
    (OUT / "uncovered.txt").write_text("\n".join(detail) + "\n")
    print(report, end="")
    for unit in below:
        listed = [d for d, item in zip(detail, missed) if unit_of(item[0]) == unit]
        print("\nuncovered in %s (%d, first %d):" % (unit, len(listed), min(len(listed), args.uncovered)))
        for text in listed[:args.uncovered]:
            print("  " + text)
    print("\nsummary in %s, every uncovered point in %s" % ((OUT / "summary.txt").relative_to(ROOT),
                                                            (OUT / "uncovered.txt").relative_to(ROOT)))
    return 1 if args.strict and below else 0


if __name__ == "__main__":
    sys.exit(main())
