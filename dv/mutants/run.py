#!/usr/bin/env python3
"""Applies each mutant row to a copy of the repository and runs its test there.

Every row of mutants.tsv is a deliberate test bug. The product is never
changed: the copy lives under build/mutants.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from table import ROOT, TABLE, load, mutate

WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equiv" / "run.sh"


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines()
    if mutate(lines, row) is None:
        return False
    path.write_text("\n".join(lines) + "\n")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated RTL folders whose rows run; empty runs all")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    waived = {row["id"]: row["reason"] for row in load(WAIVED)}
    equivalent = {row["id"]: row["method"] for row in load(EQUIVALENT)}
    if equivalent:
        print("rerunning the equivalence proofs", flush=True)
        proofs = subprocess.run(["bash", str(PROOFS)], cwd=ROOT, capture_output=True, text=True)
        if proofs.returncode != 0:
            print(proofs.stdout[-2000:] + proofs.stderr[-2000:])
            print("the equivalence proofs did not all pass, so their rows count as survivors")
            equivalent = {}
    rows = [row for row in load(TABLE) if not units or row["file"].split("/")[1] in units]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1

    def attempt(row):
        copy = ROOT / "build" / "mutants" / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        try:
            if not apply(copy, row):
                return False, "SURVIVED %s: the old text of line %s of %s is gone" % (row["id"], row["line"], row["file"])
            result = subprocess.run([sys.executable, "dv/run_tests.py", "--sim", "verilator", "--jobs", "2",
                                     "--filter", row["test"]], cwd=copy, capture_output=True, text=True)
        finally:
            shutil.rmtree(copy)
        output = result.stdout
        last = output.strip().splitlines()[-1] if output.strip() else ""
        counts = last.replace(",", "").split()
        failed = int(counts[2]) if len(counts) == 4 and counts[3] == "failed" else -1
        if failed < 0 or (failed == 0 and counts[0] == "0"):
            return False, "SURVIVED %s: the test run gave no count (%s)" % (row["id"], last)
        if "BUILD FAILED" in output:
            return False, "SURVIVED %s: the mutant does not build, which is no kill" % row["id"]
        failures = [line for line in output.splitlines() if line.startswith("FAIL ")]
        timed_out = failed > 0 and all("time-out" in line for line in failures)
        if failed > 0 and not timed_out:
            return True, "KILLED %s by %s" % (row["id"], row["test"])
        if row["id"] in waived and not timed_out:
            return True, "WAIVED %s: %s" % (row["id"], waived[row["id"]])
        if row["id"] in equivalent:
            return True, "EQUIVALENT %s: proved by %s" % (row["id"], equivalent[row["id"]])
        if timed_out:
            return False, "SURVIVED %s: its tests only ran out of wall-clock time, which is no kill" % row["id"]
        return False, "SURVIVED %s (%s:%s %s -> %s)" % (row["id"], row["file"], row["line"], row["old"], row["new"])

    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ok, message in pool.map(attempt, rows):
            print(message, flush=True)
            if ok:
                killed += 1
            else:
                survived += 1
    print("%d passed, %d failed" % (killed, survived))
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
