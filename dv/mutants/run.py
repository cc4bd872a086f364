#!/usr/bin/env python3
"""Applies each mutant row to a copy of the repository and runs its test there.

Every row of mutants.tsv is a deliberate test bug. The product is never
changed: the copy lives under build/mutants.
"""
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"


def load(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines()
    drawn = int(row["line"]) - 1
    # Follow the line if edits above it have moved it
    matches = [n for n, text in enumerate(lines) if row["old"] in text]
    if not matches:
        return False
    number = min(matches, key=lambda n: abs(n - drawn))
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines) + "\n")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated RTL folders whose rows run; empty runs all")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    waived = {row["id"]: row["reason"] for row in load(WAIVED)}
    rows = [row for row in load(TABLE) if not units or row["file"].split("/")[1] in units]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    killed = survived = 0
    for row in rows:
        copy = ROOT / "build" / "mutants" / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(copy, row):
            print("SURVIVED %s: line %s of %s no longer holds the old text" % (row["id"], row["line"], row["file"]))
            survived += 1
            continue
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--sim", "verilator", "--filter", row["test"]],
                                cwd=copy, capture_output=True, text=True)
        output = result.stdout
        last = output.strip().splitlines()[-1] if output.strip() else ""
        counts = last.replace(",", "").split()
        failed = int(counts[2]) if len(counts) == 4 and counts[3] == "failed" else -1
        if failed < 0 or (failed == 0 and counts[0] == "0"):
            print("SURVIVED %s: the test run gave no count (%s)" % (row["id"], last))
            survived += 1
        elif "BUILD FAILED" in output:
            print("SURVIVED %s: the mutant does not build, which is no kill" % row["id"])
            survived += 1
        elif failed > 0:
            print("KILLED %s by %s" % (row["id"], row["test"]))
            killed += 1
        elif row["id"] in waived:
            print("WAIVED %s: %s" % (row["id"], waived[row["id"]]))
            killed += 1
        else:
            print("SURVIVED %s (%s:%s %s -> %s)" % (row["id"], row["file"], row["line"], row["old"], row["new"]))
            survived += 1
        shutil.rmtree(copy)
    print("%d passed, %d failed" % (killed, survived))
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
