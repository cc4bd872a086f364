#!/usr/bin/env python3
"""Test runner: builds each testbench once per simulator and runs its listed tests."""
import argparse
import collections
import concurrent.futures
import itertools
import json
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("XT_BUILD", ROOT / "build")).resolve()
KNOWN = ROOT / "dv" / "tests" / "known_failing.txt"
TIMES = BUILD / "runs" / "times.json"
BUILD_THREADS = 4

# Slots a build holds: its compile runs BUILD_THREADS jobs, but Verilator's own pass runs mostly on one
BUILD_SLOTS = 2

# Run-time guess of a test never run before: its cycle limit at about 20,000 cycles per second
GUESS_CYCLES = 200000
GUESS_RATE = 20000.0


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def discover(pattern):
    tests = []
    for listing in sorted((ROOT / "dv").glob("**/tests.txt")):
        folder = listing.parent
        for line in read_lines(listing):
            words = shlex.split(line)
            name, top, seed = words[0], words[1], words[2]
            if pattern and not re.search(pattern, name):
                continue
            tests.append({"name": name, "top": top, "seed": seed, "args": words[3:], "dir": folder})
    return tests


def known_failing():
    if not KNOWN.exists():
        return set()
    return {line.split()[0] for line in read_lines(KNOWN)}


def build_verilator(folder, top, coverage):
    tag = folder.relative_to(ROOT / "dv").as_posix().replace("/", "_") + "_" + top
    obj = BUILD / ("cov" if coverage else "verilator") / tag
    # Optimize only the run-time code. The cold set-up code stays at -O0, because the coverage set-up
    # function of a top-level testbench, one call per point, takes the compiler many minutes at -O1.
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "-j", str(BUILD_THREADS),
           "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
           "--top-module", top, "-Mdir", str(obj), "-f", str(folder / "files.f")]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
    log = obj.parent / (tag + ".build.log")
    obj.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return None, log
    return obj / ("V" + top), log


def run_one(test, binary, sim, timeout, coverage):
    work = BUILD / "runs" / sim / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    if sim == "verilator":
        # Drop the data and log of an earlier run, so that a failed start, a crash or a run without
        # coverage leaves none behind
        (work / "coverage.dat").unlink(missing_ok=True)
        (work / "sim.log").unlink(missing_ok=True)
    gen = test["dir"] / "gen.py"
    plusargs = list(test["args"]) + ["+seed=" + test["seed"], "+cases=" + str(work)]
    if gen.exists():
        result = subprocess.run([sys.executable, str(gen), "--out", str(work), "--seed", test["seed"]] + test["args"],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            return False, "case generator failed:\n" + result.stdout + result.stderr
    if sim == "verilator":
        cmd = [str(binary), "+verilator+seed+" + test["seed"], "+verilator+rand+reset+2"] + plusargs
        if coverage:
            cmd.append("+verilator+coverage+file+" + str(work / "coverage.dat"))
    else:
        cmd = shlex.split(os.environ["XT_ALT_SIM"]) + [str(test["dir"] / "files.f"), test["top"], test["seed"]] + plusargs
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out after %d s" % timeout
    output = result.stdout + result.stderr
    (work / "sim.log").write_text(output)
    passed = result.returncode == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    return passed, "%.1f s, log %s" % (time.time() - start, work / "sim.log")


class Slots:
    """Processor slots shared by builds and test runs, with builds served first."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.builds_waiting = 0
        self.cond = threading.Condition()

    def take(self, wanted, build):
        wanted = min(wanted, self.count)
        with self.cond:
            if build:
                self.builds_waiting += 1
            self.cond.wait_for(lambda: self.free >= wanted and (build or self.builds_waiting == 0))
            if build:
                self.builds_waiting -= 1
            self.free -= wanted
        return wanted

    def give(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


def load_times():
    try:
        return json.loads(TIMES.read_text())
    except (OSError, ValueError):
        return {}


def run_all(args, sims):
    """Run every listed test on every simulator in one pool, longest first by the last run's times."""
    tests = discover(args.filter)
    known = known_failing()
    times = load_times()
    slots = Slots(max(1, args.jobs))
    work = queue.PriorityQueue()
    lock = threading.Lock()
    tally = {sim: {"passed": 0, "failed": 0, "known": 0, "left": len(tests), "end": 0.0} for sim in sims}
    left = [len(tests) * len(sims)]
    done = threading.Event()
    start = time.time()
    order = itertools.count()

    def estimate(sim, test):
        # Guess from the cycle limit when there is no time from an earlier run
        if sim + "/" + test["name"] in times:
            return times[sim + "/" + test["name"]]
        limits = [word.split("=", 1)[1] for word in test["args"] if word.startswith("+max_cycles=")]
        return float(limits[0] if limits else GUESS_CYCLES) / GUESS_RATE

    def report(sim, test, ok, info, seconds):
        with lock:
            counts = tally[sim]
            if ok:
                counts["passed"] += 1
                print("PASS %s %s (%s)" % (sim, test["name"], info), flush=True)
            elif test["name"] in known:
                counts["known"] += 1
                print("KNOWN FAIL %s %s (listed in known issues; %s)" % (sim, test["name"], info), flush=True)
            else:
                counts["failed"] += 1
                print("FAIL %s %s (%s)" % (sim, test["name"], info), flush=True)
            if seconds is not None:
                times[sim + "/" + test["name"]] = round(seconds, 1)
            counts["left"] -= 1
            if counts["left"] == 0:
                counts["end"] = time.time() - start
            left[0] -= 1
            if left[0] == 0:
                done.set()

    def queue_test(sim, test, binary):
        work.put((-estimate(sim, test), sim != "verilator", next(order), sim, test, binary))

    def worker():
        while True:
            sim, test, binary = work.get()[3:]
            if test is None:
                return
            taken = slots.take(1, build=False)
            began = time.time()
            try:
                ok, info = run_one(test, binary, sim, args.timeout, args.coverage)
            except Exception as error:  # noqa: BLE001, a runner fault fails the test instead of hanging
                ok, info = False, "runner error: %r" % error
            finally:
                slots.give(taken)
            report(sim, test, ok, info, time.time() - began)

    def build(folder, top):
        taken = slots.take(BUILD_SLOTS, build=True)
        try:
            return build_verilator(folder, top, args.coverage)
        finally:
            slots.give(taken)

    for sim in sims:
        print("running %d tests on %s%s" % (len(tests), sim, " with coverage" if sim == "verilator" and args.coverage
                                            else ""), flush=True)
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    if not tests:
        done.set()
    if "alt" in sims:
        for test in tests:
            queue_test("alt", test, None)

    # Build the testbenches with the longest runs first, and queue their tests as each build ends
    if "verilator" in sims and tests:
        groups = collections.defaultdict(list)
        for test in tests:
            groups[(test["dir"], test["top"])].append(test)
        keys = sorted(groups, key=lambda key: -sum(estimate("verilator", t) for t in groups[key]))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // BUILD_THREADS)) as pool:
            futures = {pool.submit(build, folder, top): (folder, top) for folder, top in keys}
            for future in concurrent.futures.as_completed(futures):
                key = futures[future]
                binary, log = future.result()
                if binary:
                    print("built %s %s" % (key[0].relative_to(ROOT), key[1]), flush=True)
                    for test in groups[key]:
                        queue_test("verilator", test, binary)
                else:
                    print("BUILD FAILED %s %s, log %s" % (key[0].relative_to(ROOT), key[1], log), flush=True)
                    for test in groups[key]:
                        report("verilator", test, False, "build failed", None)

    done.wait()
    for _ in threads:
        work.put((float("inf"), True, next(order), None, None, None))
    for thread in threads:
        thread.join()
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    TIMES.write_text(json.dumps(times, indent=1, sort_keys=True))
    for sim in sims:
        counts = tally[sim]
        print("%s: %d passed, %d failed, %d known failures, last result after %.0f s" % (
            sim, counts["passed"], counts["failed"], counts["known"], counts["end"]), flush=True)
    print("wall time %.0f s on %d jobs" % (time.time() - start, args.jobs), flush=True)
    return sum(tally[sim]["passed"] for sim in sims), sum(tally[sim]["failed"] for sim in sims)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator", help="verilator, alt, or both separated by a comma")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()
    sims = []
    total_failed = 0
    for sim in args.sim.split(","):
        if sim not in ("verilator", "alt"):
            parser.error("unknown simulator " + sim)
        if sim == "alt" and not os.environ.get("XT_ALT_SIM"):
            print("no simulator command in XT_ALT_SIM")
            total_failed += 1
            continue
        sims.append(sim)
    passed, failed = run_all(args, sims) if sims else (0, 0)
    total_failed += failed
    print("%d passed, %d failed" % (passed, total_failed))
    return 0 if total_failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
