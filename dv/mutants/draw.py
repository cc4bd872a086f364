#!/usr/bin/env python3
"""Draws mutant lines with shuf and appends rows to the mutant table.

The rows are deliberate test bugs. Each is applied to a copy of the
repository by run.py, never to the product.
"""
import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r" \+ 1", " - 1"),
    (r" - 1", " + 1"),
    (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    (r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    (r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

CONTROL = re.compile(r"valid|ready|state|req|go\b|done|first|last|_en\b|we\b|arm|start|busy|grant|count|flush|owner")


def candidates(unit, pattern="*.v"):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob(pattern)):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if not code.strip() or code.strip().startswith(("input", "output", "parameter", "localparam", "`", "for ")):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path.relative_to(ROOT).as_posix(), number, kind, code.rstrip(), pattern, replacement))
                    break
    return rows


def changed_lines(revision, path):
    """Line numbers of path that differ from revision, from the hunks of git diff."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    lines = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
        first = int(start)
        lines.update(range(first, first + (1 if length == "" else int(length))))
    return lines


def shuf(lines, count, seed):
    source = ROOT / "dv" / "mutants" / "seed.txt"
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + str(source)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="RTL folder under rtl/")
    parser.add_argument("--test", required=True, help="test name pattern that must catch the faults")
    parser.add_argument("--files", default="*.v", help="file pattern within the unit's folder")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--changed-since", help="draw only from lines changed since this revision")
    args = parser.parse_args()

    rows = candidates(args.unit, args.files)
    if args.changed_since:
        changed = {path: changed_lines(args.changed_since, path) for path in {r[0] for r in rows}}
        rows = [r for r in rows if r[1] in changed[r[0]]]
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    taken = {tuple(line.split("\t")[1:3]) for line in existing[1:]}
    next_id = max([int(line.split("\t")[0][1:]) + 1 for line in existing[1:]] or [0])
    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = ["%s:%d" % (r[0], r[1]) for r in rows if r[2] == kind and (r[0], str(r[1])) not in taken]
        for key in shuf(pool, count, args.unit):
            row = next(r for r in rows if "%s:%d" % (r[0], r[1]) == key)
            old = row[3].strip()
            new = re.sub(row[4], row[5], old, count=1)
            added.append("\t".join(["M%02d" % next_id, row[0], str(row[1]), kind, old, new, args.test]))
            next_id += 1
    if not existing:
        existing = ["id\tfile\tline\tkind\told\tnew\ttest"]
    TABLE.write_text("\n".join(existing + added) + "\n")
    for line in added:
        print(line)


if __name__ == "__main__":
    main()
