#!/usr/bin/env python3
"""Applies each mutant row to a copy of the repository and runs its test there.

Every row of mutants.tsv is a deliberate test bug. The product is never
changed: the copy lives under build/mutants, and every row builds in a
build folder of its own inside its copy.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from table import ROOT, TABLE, load, mutate

sys.path.insert(0, str(ROOT / "dv"))
import cores  # noqa: E402
from run_tests import BUILD, build_key, discover, load_table, measured_run  # noqa: E402

WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equiv" / "run.sh"

# Processor seconds of each equivalence proof with its vacuity run (sh dv/mutants/equiv/run.sh ID on a
# loaded machine), which a CI run needs to start the longest work first. A proof missing here counts as
# PROOF_GUESS.
PROOF_SECONDS = {"M16": 382, "M25": 7, "M28": 27, "M29": 31}
PROOF_GUESS = 600.0

# Testbenches that a row builds with the C++ at -O0. Their build takes 40 to 80 processor seconds less than
# at -O1 (the register block's a third), while the rows' tests that end them run for seconds. Every other
# testbench builds at -O1, because the -O0 build saves it 20 seconds at most and its tests run 4 to 16 times
# slower, which costs more where a row runs many tests or a test runs to its watchdog.
QUICK_BUILD = "tb_xt_(csr|top|ingress)"


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines()
    if mutate(lines, row) is None:
        return False
    path.write_text("\n".join(lines) + "\n")
    return True


def row_estimate(row, table, row_jobs):
    """Guess the processor seconds of a row's build and tests on its own cores."""
    tests = discover(row["test"])
    benches = {(test["dir"], test["top"]) for test in tests}
    build = 0.0
    for folder, top in benches:
        # A coverage build takes longer than a plain one, so it stands in when the plain one is missing
        kind = "quick" if re.fullmatch(QUICK_BUILD, top) else "verilator"
        build += table.get(build_key(folder, top, kind), table.get(build_key(folder, top, "cov"), 120.0))
    runs = sum(table.get("verilator/" + test["name"], 10.0) for test in tests)
    return build + runs / row_jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated RTL folders whose rows run; empty runs all")
    parser.add_argument("--rows", default="", help="comma-separated row ids to run; empty runs the units' rows")
    # Inside a CI run the run's broker hands out the cores, so rows waiting for them cost nothing
    rows_at_once = 4 if cores.ADDRESS else max(1, (os.cpu_count() or 2) // 2)
    parser.add_argument("--jobs", type=int, default=rows_at_once, help="rows at once")
    parser.add_argument("--row-jobs", type=int, default=2, help="test runs at once within a row")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    waived = {row["id"]: row["reason"] for row in load(WAIVED)}
    equivalent = {row["id"]: row["method"] for row in load(EQUIVALENT)}
    rows = [row for row in load(TABLE) if not units or row["file"].split("/")[1] in units]
    ids = set(filter(None, args.rows.split(",")))
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    start = time.time()

    # Rerun the equivalence proofs beside the rows, each on its own slots, and wait for them only where a
    # row needs them
    proved = {}
    proofs_done = {}

    def prove(ident):
        try:
            # Give a k-induction proof two slots, because it runs its base case and its step at once
            engines = (ROOT / "dv" / "mutants" / "equiv" / ident / "proof.sby").read_text()
            count = 2 if "smtbmc" in engines else 1
            handle = cores.take(count, PROOF_SECONDS.get(ident, PROOF_GUESS))
            try:
                status, output, errors, cpu = measured_run(["sh", str(PROOFS), ident], cwd=ROOT)
            finally:
                cores.give(handle)
            proved[ident] = status == 0
            print("equivalence proof of %s %s after %.0f s, %.0f s processor" % (
                ident, "passed" if proved[ident] else "FAILED", time.time() - start, cpu), flush=True)
            if not proved[ident]:
                print(output[-2000:] + errors[-2000:])
                print("the equivalence proof of %s did not pass, so its row counts as a survivor" % ident, flush=True)
        finally:
            proofs_done[ident].set()

    needed = [row["id"] for row in rows if row["id"] in equivalent]
    for ident in needed:
        proofs_done[ident] = threading.Event()
    if needed:
        print("rerunning the equivalence proofs of %s" % " ".join(needed), flush=True)
        for ident in needed:
            threading.Thread(target=prove, args=(ident,), daemon=True).start()

    # Start the rows whose build and tests take longest first
    table = load_table()
    estimates = {row["id"]: row_estimate(row, table, args.row_jobs) for row in rows}
    order = sorted(rows, key=lambda row: -estimates[row["id"]])
    print("running %d rows, %d at once with %d test runs each, longest first: %s" % (
        len(rows), args.jobs, args.row_jobs, " ".join(row["id"] for row in order)), flush=True)

    def attempt(row):
        copy = BUILD / "mutants" / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        began = time.time()
        try:
            if not apply(copy, row):
                return False, "SURVIVED %s: the old text of line %s of %s is gone" % (row["id"], row["line"], row["file"])

            # Point the copy's runner at a build folder inside the copy, whatever XT_BUILD says, and let each
            # of its requests for slots count the whole row, so that a CI run starts the long rows early
            env = dict(os.environ, XT_BUILD=str(copy / "build"), XT_CORES_TAIL="%.0f" % estimates[row["id"]])
            # One failing test kills the row, so the row stops there and runs its quickest tests first
            command = [sys.executable, "dv/run_tests.py", "--sim", "verilator", "--jobs", str(args.row_jobs),
                       "--quick-build", QUICK_BUILD, "--first-failure", "--quickest-first", "--filter", row["test"]]
            status, output, _, cpu = measured_run(command, cwd=copy, env=env)
        finally:
            shutil.rmtree(copy)
        tally = [line for line in output.splitlines() if line.startswith("verilator: ")]
        built = [line for line in output.splitlines() if line.startswith(("built ", "BUILD FAILED "))]
        print("  %s ran in %.0f s, %.0f s processor, %s%s" % (
            row["id"], time.time() - began, cpu, "; ".join(built) + "; " if built else "",
            tally[0][len("verilator: "):] if tally else "no tally"), flush=True)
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
            proofs_done[row["id"]].wait()
            if proved.get(row["id"]):
                return True, "EQUIVALENT %s: proved by %s" % (row["id"], equivalent[row["id"]])
        if timed_out:
            return False, "SURVIVED %s: its tests only ran out of wall-clock time, which is no kill" % row["id"]
        return False, "SURVIVED %s (%s:%s %s -> %s)" % (row["id"], row["file"], row["line"], row["old"], row["new"])

    killed = survived = 0
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(attempt, row): row["id"] for row in order}
        for future in concurrent.futures.as_completed(futures):
            verdicts[futures[future]] = future.result()

    # Give the verdicts in table order
    for event in proofs_done.values():
        event.wait()
    for row in rows:
        ok, message = verdicts[row["id"]]
        print(message, flush=True)
        if ok:
            killed += 1
        else:
            survived += 1
    print("wall time %.0f s" % (time.time() - start))
    print("%d passed, %d failed" % (killed, survived))
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
