#!/usr/bin/env python3
"""Code and cover point coverage report"""
import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
BUILD_CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"
COVER_MODULES = (ROOT / "dv" / "sva" / "xt_top_cover.sv", ROOT / "dv" / "sva" / "xt_trk_cover.sv",
                 ROOT / "dv" / "sva" / "xt_excise_cover.sv")
TARGET = 90.0
KINDS = ("line", "branch")

# Points that only the stimulus knows, printed by the testbench as "COVER name"
COUNTED = collections.OrderedDict([
    ("k_one", "detection of a signal injected at k = 1"),
    ("k_n", "detection of a signal injected at k = N"),
    ("data_transition_in_block", "data sign change inside a channel of 2NK samples"),
])
COVER_LINE = re.compile(r"^COVER (\w+)\s*$", re.M)

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import BUILD, SUITES, discover, select  # noqa: E402

OUT = BUILD / "coverage"
RUNS = BUILD / "runs" / "verilator"


def shown(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def parse_record(text):
    body, count = text.rsplit("' ", 1)
    fields = {}
    for item in body[len("C '"):].split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(count)


def read_points(path, skip_code=False):
    # Skipping the line and branch records unparsed saves most of the time of a per-test read
    code = tuple("\x01t\x02%s\x01" % kind for kind in KINDS) if skip_code else ()
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("C '") and not any(marker in text for marker in code):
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
                      "where": "%s:%d" % (path.name, number), "used": 0, "hit": 0})
    return rules


def excluded(rules, key, count):
    name, line, kind, comment = key[:4]
    for rule in rules:
        if rule["file"] == name and rule["line"] in ("*", line) and rule["kind"] in ("*", comment, kind):
            rule["used"] += 1
            rule["hit"] += count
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
    print("merging %d coverage files into %s" % (len(files), shown(merged)), flush=True)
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
        if excluded(rules, key, entry["count"]):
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
    # Sum each cover property and covergroup bin over instances and tests
    hits = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") in KINDS or fields.get("t") == "toggle":
            continue
        if fields.get("t") == "covergroup":
            label = fields.get("h", "").replace("__vlAnonCG_", "")
        else:
            label = fields.get("o", "")
        key = (fields.get("f", "?"), int(fields.get("l", 0)), label)
        hits[key] = hits.get(key, 0) + count
    return collections.OrderedDict(sorted(hits.items()))


def plan_labels():
    # Name every test plan point by its cover module and label, and stop on a label used twice
    labels = []
    for path in COVER_MODULES:
        text = path.read_text()
        for label in re.findall(r"^\s*(c_\w+)\s*:\s*(?:\n\s*)?cover\s+property", text, re.M):
            if any(label == other for _, other in labels):
                sys.exit("cover point %s is named twice in %s" % (label, ", ".join(shown(p) for p in COVER_MODULES)))
            labels.append((shown(path), label))
    return labels


def count_events(tests):
    # Count "COVER name" lines in the logs of passing runs
    counts = collections.Counter()
    where = collections.defaultdict(list)
    for test in tests:
        log = RUNS / test["name"] / "sim.log"
        if not log.exists():
            continue
        text = log.read_text(errors="replace")
        if "TEST PASSED" not in text or "TEST FAILED" in text:
            continue
        for name in COVER_LINE.findall(text):
            counts[name] += 1
            if test["name"] not in where[name]:
                where[name].append(test["name"])
    return counts, where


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
    parser.add_argument("--suite", choices=SUITES, default="full",
                        help="the tests of the runner's suite: full, or ci without the regress-only tests")
    parser.add_argument("--uncovered", type=int, default=40,
                        help="uncovered points listed per unit below target on the console")
    parser.add_argument("--strict", action="store_true",
                        help="exit 1 when the total or a unit is below target, a cover point is not hit or an "
                        "exclusion is stale")
    args = parser.parse_args()

    # Collect the per-test data of the listed tests; a test without data fails the report
    tests = select(discover(args.filter), args.suite)[0]
    files, absent = [], []
    for test in tests:
        data = RUNS / test["name"] / "coverage.dat"
        if data.exists():
            files.append(data)
        else:
            absent.append(test["name"])
    print("coverage data of %d listed tests of the %s suite in %s" % (len(tests), args.suite, shown(RUNS)), flush=True)
    for name in absent[:20]:
        print("no coverage data for %s" % name, flush=True)
    if len(absent) > 20:
        print("... and %d more tests without data" % (len(absent) - 20), flush=True)
    if absent or not files:
        print("FAILED: coverage data missing for %d of %d tests; run make test (the Verilator pass "
              "with coverage) first" % (len(absent), len(tests)))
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
    print("annotated sources in %s" % shown(annotated), flush=True)

    # Count line and branch points per unit and file
    rules = read_exclusions(EXCLUSIONS)
    dropped = check_build_config(rules)
    table, missed, skipped = summarise(code_points(points), rules)
    lines = ["Coverage of rtl/ over %d test runs" % len(files),
             "line = block, case item and else-if arm points, branch = if/else and ?: arm points, "
             "one point per source location over every instance",
             "", "%-34s %-22s %-22s" % ("unit", "line", "branch")]
    units = sorted(scope[1] for scope in table if scope[0] == "unit")
    for unit in units:
        lines.append(row(unit, table[("unit", unit)]))
    lines.append(row("total", table[("total", "")]))
    lines += ["", "%-34s %-22s %-22s" % ("file", "line", "branch")]
    files_below = []
    for name in sorted(scope[1] for scope in table if scope[0] == "file"):
        lines.append(row(name, table[("file", name)]))
        if any(percent(*table[("file", name)][k]) < TARGET for k in KINDS):
            files_below.append(name)
    lines += ["", "* below the %.0f%% target" % TARGET,
              "files below target on their own: %s" % (", ".join(files_below) or "none"),
              "%d points excluded by %d rules in %s" % (len(skipped), len(rules), shown(EXCLUSIONS))]
    for name in dropped:
        lines.append("%s left out of the coverage build (see %s)" % (name, shown(EXCLUSIONS)))
    # An exclusion that matches nothing or a reached point has gone stale
    stale = []
    for rule in rules:
        if rule["line"] == "*":
            continue
        if not rule["used"]:
            stale.append("exclusion %s matches no point: %s:%s %s" % (rule["where"], rule["file"], rule["line"],
                                                                     rule["kind"]))
        elif rule["hit"]:
            stale.append("exclusion %s matches a point reached %d times: %s:%s %s" % (
                rule["where"], rule["hit"], rule["file"], rule["line"], rule["kind"]))
    lines += stale

    # Check the test plan's cover points
    covers = cover_points(points)
    plan_hits = collections.OrderedDict((point, None) for point in plan_labels())
    plan_files = {name for name, _ in plan_hits}
    plan_tests = collections.defaultdict(list)
    for (name, _, label), count in covers.items():
        if (name, label) in plan_hits:
            plan_hits[(name, label)] = (plan_hits[(name, label)] or 0) + count
    # Name the tests whose own data hits each point
    for data in files:
        for fields, count in read_points(data, skip_code=True):
            point = (fields.get("f", "?"), fields.get("o", ""))
            if count and fields.get("t") not in KINDS and point in plan_hits:
                if data.parent.name not in plan_tests[point]:
                    plan_tests[point].append(data.parent.name)
    events, event_tests = count_events(tests)
    unhit = []
    lines += ["", "Test plan cover points (cover property in %s, hits over all runs)" % ", ".join(sorted(plan_files))]
    for (name, label), count in plan_hits.items():
        if count is None:
            lines.append("%8s  %s  NOT IN THE DATA" % ("-", label))
            unhit.append(label)
        else:
            tests = plan_tests[(name, label)]
            shown_tests = ", ".join(tests[:4]) + (" and %d more" % (len(tests) - 4) if len(tests) > 4 else "")
            lines.append("%8d  %s%s" % (count, label, " (%s)" % shown_tests if count else "  NOT HIT"))
            if not count:
                unhit.append(label)
    lines += ["", "Test plan cover events (COVER lines in the logs of passing runs)"]
    for name, meaning in COUNTED.items():
        count = events.get(name, 0)
        lines.append("%8d  %s, %s%s" % (count, name, meaning,
                                         " (%s)" % ", ".join(event_tests[name]) if count else "  NOT HIT"))
        if not count:
            unhit.append(name)
    for name in sorted(set(events) - set(COUNTED)):
        lines.append("%8d  %s, not a test plan event" % (events[name], name))

    # List the other cover points
    lines += ["", "Other cover points (checkers and testbench covergroups)"]
    others = [(key, count) for key, count in covers.items() if key[0] not in plan_files]
    for (name, line, label), count in others:
        lines.append("%8d  %s:%d  %s%s" % (count, name, line, label, "" if count else "  NOT HIT"))
        if not count:
            unhit.append("%s:%d %s" % (name, line, label))
    if not others:
        lines.append("none recorded")
    report = "\n".join(lines) + "\n"
    (OUT / "summary.txt").write_text(report)

    # Write every uncovered point
    below = [u for u in units if any(percent(*table[("unit", u)][k]) < TARGET for k in KINDS)]
    total_below = [k for k in KINDS if percent(*table[("total", "")][k]) < TARGET]
    detail = ["%s:%d %s %s (lines %s)" % item for item in missed]
    (OUT / "uncovered.txt").write_text("\n".join(detail) + "\n")
    print(report, end="")
    for unit in below:
        listed = [d for d, item in zip(detail, missed) if unit_of(item[0]) == unit]
        print("\nuncovered in %s (%d, first %d):" % (unit, len(listed), min(len(listed), args.uncovered)))
        for text in listed[:args.uncovered]:
            print("  " + text)
    print("\nsummary in %s, every uncovered point in %s" % (shown(OUT / "summary.txt"),
                                                            shown(OUT / "uncovered.txt")))
    problems = []
    if total_below:
        problems.append("total %s below %.0f%%" % (" and ".join(total_below), TARGET))
    if below:
        problems.append("units below target: %s" % ", ".join(below))
    if unhit:
        problems.append("cover points not hit: %s" % ", ".join(unhit))
    if stale:
        problems.append("%d stale exclusions in %s" % (len(stale), shown(EXCLUSIONS)))
    for text in problems:
        print(("FAILED: " if args.strict else "note: ") + text)
    if args.strict and problems:
        return 1
    print("coverage report passed" if args.strict else "coverage report written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
