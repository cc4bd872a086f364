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
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

import cores

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("XT_BUILD", ROOT / "build")).resolve()
KNOWN = ROOT / "dv" / "tests" / "known_failing.txt"
REGRESS_ONLY = ROOT / "dv" / "tests" / "regress_only.txt"
BOTH_IN_CI = ROOT / "dv" / "tests" / "both_simulators_ci.txt"
SUITES = ("full", "ci")
TIMES = BUILD / "runs" / "times.json"
TABLE = ROOT / "dv" / "tests" / "run_times.tsv"
BUILD_THREADS = 4

# Slots a build holds. Its compile runs BUILD_THREADS jobs on a few large files, but a build keeps only
# about 1.2 to 1.6 cores busy over its run, so a second slot would mostly stand idle.
BUILD_SLOTS = 1

# Run-time guess of a test never run before: its cycle limit at about 20,000 cycles per second
GUESS_CYCLES = 200000
GUESS_RATE = 20000.0

# Build-time guess of a testbench never built before, in processor seconds
GUESS_BUILD = 120.0

# A build of fewer processor seconds found its testbench up to date and compiled nothing, so its time
# is no estimate of a build
UP_TO_DATE = 5.0


def measured_run(cmd, timeout=None, log=None, stop=None, **kwargs):
    """Run a command and return its exit status (None on a time-out), output, errors and processor seconds.

    The processor seconds are those of the command and every process it waited for, so they stay
    near the run's wall time on an idle core however loaded the machine is. The command is also
    killed, with the status None, once the stop event is set.
    """
    with tempfile.TemporaryFile() as out, tempfile.TemporaryFile() as err:
        process = subprocess.Popen(cmd, stdout=log or out, stderr=subprocess.STDOUT if log else err, **kwargs)
        deadline = time.time() + timeout if timeout else None
        killed = False

        # Reap the child here, because only wait4 gives its processor time
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if ((deadline and time.time() > deadline) or (stop is not None and stop.is_set())) and not killed:
                os.kill(process.pid, signal.SIGKILL)
                killed = True
            time.sleep(0.1)
        process.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        err.seek(0)
        output = out.read().decode(errors="replace")
        errors = err.read().decode(errors="replace")
    return (None if killed else process.returncode), output, errors, usage.ru_utime + usage.ru_stime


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


def read_rules(path, names, kind="test"):
    """Return the pattern and reason of every line of a list, each pattern matching at least one name.

    In a test list a pattern matches the whole test name or the whole path of the test, such as
    dv/unit/trk/trk_stop. The proof runner reads its own list with kind "proof".
    """
    rules = []
    for line in read_lines(path):
        words = line.split(None, 1)
        if len(words) < 2:
            sys.exit("%s: a pattern without a reason: %s" % (path.name, line))
        pattern = re.compile(words[0])
        if not any(pattern.fullmatch(name) for name in names):
            sys.exit("%s: the pattern %s matches no %s" % (path.name, words[0], kind))
        rules.append((pattern, words[1]))
    return rules


def test_path(test):
    return test["dir"].relative_to(ROOT).as_posix() + "/" + test["name"]


def matching(rules, test):
    """Return the reason of the first rule that names the test, or None."""
    for pattern, reason in rules:
        if pattern.fullmatch(test["name"]) or pattern.fullmatch(test_path(test)):
            return reason
    return None


def suite_lists():
    """Return the rules of the tests that only make regress runs and of those that CI runs in both simulators."""
    everything = discover("")
    names = [test["name"] for test in everything] + [test_path(test) for test in everything]
    return read_rules(REGRESS_ONLY, names), read_rules(BOTH_IN_CI, names)


def select(tests, suite):
    """Split the tests of a suite into those Verilator runs and those the second simulator runs.

    The full suite runs every test in both. CI leaves out the tests of regress_only.txt and runs in the
    second simulator only the tests of both_simulators_ci.txt. The third value maps each left-out test
    to its reason.
    """
    if suite == "full":
        return list(tests), list(tests), {}
    regress_rules, both_rules = suite_lists()
    left_out = {}
    kept = []
    for test in tests:
        reason = matching(regress_rules, test)
        if reason is None:
            kept.append(test)
        else:
            left_out[test["name"]] = reason
    both = [test for test in kept if matching(both_rules, test) is not None]
    return kept, both, left_out


def build_verilator(folder, top, kind):
    """Build a testbench of one kind: cov (with coverage), verilator (plain) or quick (plain, C++ at -O0)."""
    tag = folder.relative_to(ROOT / "dv").as_posix().replace("/", "_") + "_" + top
    obj = BUILD / kind / tag
    # Optimize only the run-time code. The cold set-up code stays at -O0, because the coverage set-up
    # function of a top-level testbench, one call per point, takes the compiler many minutes at -O1.
    level = "-O0" if kind == "quick" else "-O1"
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "-j", str(BUILD_THREADS),
           "-MAKEFLAGS", "OPT_FAST=" + level, "-MAKEFLAGS", "OPT_GLOBAL=" + level,
           "--top-module", top, "-Mdir", str(obj), "-f", str(folder / "files.f")]
    if kind == "cov":
        cmd += ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
    log = obj.parent / (tag + ".build.log")
    obj.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        status, _, _, cpu = measured_run(cmd, cwd=ROOT, log=handle)
    if status != 0:
        return None, log, cpu
    return obj / ("V" + top), log, cpu


def build_key(folder, top, kind):
    tag = folder.relative_to(ROOT / "dv").as_posix().replace("/", "_") + "_" + top
    return "build/%s/%s" % (kind, tag)


def build_kind(args, top):
    if args.coverage:
        return "cov"
    return "quick" if args.quick_build and re.fullmatch(args.quick_build, top) else "verilator"


def write_cases(test):
    """Run a test's case generator and return the folder of its cases, an error or None, and its processor seconds.

    A test without a generator reads its (empty) run folder, as before.
    """
    gen = test["dir"] / "gen.py"
    if not gen.exists():
        return None, None, 0.0
    folder = BUILD / "runs" / "cases" / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    status, output, errors, cpu = measured_run(
        [sys.executable, str(gen), "--out", str(folder), "--seed", test["seed"]] + test["args"], cwd=ROOT)
    if status != 0:
        return folder, "case generator failed:\n" + output + errors, cpu
    return folder, None, cpu


def run_one(test, binary, sim, timeout, coverage, stop=None, cases=write_cases):
    """Run one test and return whether it passed (None if stopped), a note, and its processor seconds."""
    work = BUILD / "runs" / sim / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    if sim == "verilator":
        # Drop the data and log of an earlier run, so that a failed start, a crash or a run without
        # coverage leaves none behind
        (work / "coverage.dat").unlink(missing_ok=True)
        (work / "sim.log").unlink(missing_ok=True)
    folder, error, generated = cases(test)
    if error:
        return False, error, None
    plusargs = list(test["args"]) + ["+seed=" + test["seed"], "+cases=" + str(folder or work)]
    if sim == "verilator":
        cmd = [str(binary), "+verilator+seed+" + test["seed"], "+verilator+rand+reset+2"] + plusargs
        if coverage:
            cmd.append("+verilator+coverage+file+" + str(work / "coverage.dat"))
    else:
        cmd = shlex.split(os.environ["XT_ALT_SIM"]) + [str(test["dir"] / "files.f"), test["top"], test["seed"]] + plusargs
    start = time.time()
    status, output, errors, cpu = measured_run(cmd, timeout, stop=stop, cwd=ROOT)
    cpu += generated
    if status is None and stop is not None and stop.is_set():
        return None, "stopped after the first failure", None
    if status is None:
        return False, "wall-clock time-out after %d s" % timeout, None
    output += errors
    (work / "sim.log").write_text(output)
    passed = status == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    return passed, "%.1f s, %.1f s processor, log %s" % (time.time() - start, cpu, work / "sim.log"), cpu


class Slots:
    """Processor slots shared by builds and test runs, with builds served first.

    Inside a CI run the slots are also taken from the run's broker, which shares the cores among stages.
    """

    def __init__(self, count):
        self.count = count
        self.free = count
        self.builds_waiting = 0
        self.cond = threading.Condition()

    def take(self, wanted, build, seconds=0.0):
        wanted = min(wanted, self.count)
        with self.cond:
            if build:
                self.builds_waiting += 1
            self.cond.wait_for(lambda: self.free >= wanted and (build or self.builds_waiting == 0))
            if build:
                self.builds_waiting -= 1
            self.free -= wanted
        try:
            handle = cores.take(wanted, seconds)
        except BaseException:
            self.give((wanted, None))
            raise
        return wanted, handle

    def give(self, taken):
        count, handle = taken
        cores.give(handle)
        with self.cond:
            self.free += count
            self.cond.notify_all()


def load_times():
    """Return the wall and processor seconds of the last run of every test and build."""
    try:
        times = json.loads(TIMES.read_text())
    except (OSError, ValueError):
        return {}
    return {key: value if isinstance(value, dict) else {"wall": value} for key, value in times.items()}


def save_times(times):
    # Write after every result, so that a stopped run keeps the times of the runs it finished
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    partial = TIMES.with_suffix(".part")
    partial.write_text(json.dumps(times, indent=1, sort_keys=True))
    partial.replace(TIMES)


def load_table():
    """Return the committed processor seconds of each test and build."""
    if not TABLE.exists():
        return {}
    table = {}
    for line in read_lines(TABLE):
        key, seconds = line.split()
        if not (key.startswith("build/") and float(seconds) < UP_TO_DATE):
            table[key] = float(seconds)
    return table


def run_all(args, sims):
    """Run every listed test on every simulator in one pool, longest first by the last run's times.

    With args.quickest_first the quickest start first instead, and with args.first_failure the run
    stops at its first failure that is not a time-out.
    """
    tests = discover(args.filter)
    known = known_failing()
    times = load_times()
    table = load_table()
    slots = Slots(max(1, args.jobs))
    work = queue.PriorityQueue()
    lock = threading.Lock()
    progress = threading.Condition(lock)

    # CI leaves out the regress-only tests and runs a named subset in the second simulator
    kept, both, left_out = select(tests, args.suite)
    runs = {sim: list(both if sim == "alt" else kept) for sim in sims}
    tests = kept

    tally = {sim: {"passed": 0, "failed": 0, "known": 0, "stopped": 0, "left": len(runs[sim]), "end": 0.0,
                   "cpu": 0.0} for sim in sims}
    left = [sum(len(runs[sim]) for sim in sims)]
    done = threading.Event()
    stop = threading.Event()

    # Write each test's cases once for both simulators, because its generator gives the same files for
    # the same seed and plusargs, and the second run of a test waits for the first one's files
    generated = {}
    generating = collections.defaultdict(threading.Lock)

    def cases(test):
        with lock:
            guard = generating[test["name"]]
        with guard:
            if test["name"] in generated:
                folder, error, _ = generated[test["name"]]
                return folder, error, 0.0
            generated[test["name"]] = write_cases(test)
            return generated[test["name"]]
    sign = 1 if args.quickest_first else -1
    start = time.time()
    order = itertools.count()

    def known_seconds(key):
        # Prefer processor seconds, which do not depend on the load of the last run
        if "cpu" in times.get(key, {}):
            return times[key]["cpu"]
        if key in table:
            return table[key]
        return times.get(key, {}).get("wall")

    def cycle_guess(test):
        limits = [word.split("=", 1)[1] for word in test["args"] if word.startswith("+max_cycles=")]
        return float(limits[0] if limits else GUESS_CYCLES) / GUESS_RATE

    # Scale the cycle-limit guesses of each simulator and testbench to the seconds known for their other
    # tests, so that guessed and known tests are ordered alike
    scales = {}
    for sim in sims:
        sums = collections.defaultdict(lambda: [0.0, 0.0])
        for test in tests:
            seconds = known_seconds(sim + "/" + test["name"])
            if seconds is not None:
                for key in ((test["dir"], test["top"]), None):
                    sums[key][0] += seconds
                    sums[key][1] += cycle_guess(test)
        scales[sim] = {key: known / guessed for key, (known, guessed) in sums.items() if guessed > 0}

    def estimate(sim, test):
        # Guess from the cycle limit when neither the last run nor the table has the test
        seconds = known_seconds(sim + "/" + test["name"])
        if seconds is not None:
            return seconds
        scale = scales[sim].get((test["dir"], test["top"]), scales[sim].get(None, 1.0))
        return scale * cycle_guess(test)

    def build_estimate(folder, top):
        # A coverage build takes longer than a plain one, so it stands in when the plain one is unknown
        seconds = known_seconds(build_key(folder, top, build_kind(args, top)))
        if seconds is None:
            seconds = known_seconds(build_key(folder, top, "cov"))
        return (GUESS_BUILD if seconds is None else seconds) / BUILD_THREADS

    def report(sim, test, ok, info, seconds, cpu):
        with lock:
            counts = tally[sim]
            if ok is None:
                counts["stopped"] += 1
                print("NOT RUN %s %s (%s)" % (sim, test["name"], info), flush=True)
            elif ok:
                counts["passed"] += 1
                print("PASS %s %s (%s)" % (sim, test["name"], info), flush=True)
            elif test["name"] in known:
                counts["known"] += 1
                print("KNOWN FAIL %s %s (listed in known issues; %s)" % (sim, test["name"], info), flush=True)
            else:
                counts["failed"] += 1
                print("FAIL %s %s (%s)" % (sim, test["name"], info), flush=True)
                # A time-out is no verdict on the design, so the run goes on after one
                if args.first_failure and not info.startswith("wall-clock time-out") and not stop.is_set():
                    stop.set()
                    print("stopping at the first failure: no further test starts", flush=True)
            if cpu is not None:
                times[sim + "/" + test["name"]] = {"wall": round(seconds, 1), "cpu": round(cpu, 1)}
                counts["cpu"] += cpu
                save_times(times)
            counts["left"] -= 1
            if counts["left"] == 0:
                counts["end"] = time.time() - start
            left[0] -= 1
            if left[0] == 0:
                done.set()
            progress.notify_all()

    def queue_test(sim, test, binary):
        work.put((sign * estimate(sim, test), sim != "verilator", next(order), sim, test, binary))

    def worker():
        while True:
            sim, test, binary = work.get()[3:]
            if test is None:
                return
            if stop.is_set():
                report(sim, test, None, "not started after the first failure", None, None)
                continue
            taken = slots.take(1, build=False, seconds=estimate(sim, test))
            began = time.time()
            try:
                if stop.is_set():
                    ok, info, cpu = None, "not started after the first failure", None
                else:
                    ok, info, cpu = run_one(test, binary, sim, args.timeout, args.coverage, stop, cases)
            except Exception as error:  # noqa: BLE001, a runner fault fails the test instead of hanging
                ok, info, cpu = False, "runner error: %r" % error, None
            finally:
                slots.give(taken)
            report(sim, test, ok, info, time.time() - began, cpu)

    def build(folder, top, chain):
        if stop.is_set():
            return None, None, 0.0, 0.0
        taken = slots.take(BUILD_SLOTS, build=True, seconds=chain)
        began = time.time()
        try:
            if stop.is_set():
                return None, None, 0.0, 0.0
            binary, log, cpu = build_verilator(folder, top, build_kind(args, top))
        finally:
            slots.give(taken)
        if binary:
            with lock:
                if cpu >= UP_TO_DATE:
                    times[build_key(folder, top, build_kind(args, top))] = {
                        "wall": round(time.time() - began, 1), "cpu": round(cpu, 1)}
                tally["verilator"]["cpu"] += cpu
        return binary, log, time.time() - began, cpu

    for sim in sims:
        covered = " with coverage" if sim == "verilator" and args.coverage else ""
        print("running %d tests on %s%s" % (len(runs[sim]), sim, covered), flush=True)
    for name, reason in left_out.items():
        print("REGRESS ONLY %s (%s: %s)" % (name, REGRESS_ONLY.relative_to(ROOT), reason), flush=True)
    if args.first_failure:
        print("stopping at the first failure that is not a time-out", flush=True)
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    if not left[0]:
        done.set()
    if "alt" in sims:
        for test in runs["alt"]:
            queue_test("alt", test, None)

    def built(key, binary, log, seconds, cpu):
        # Queue the tests of a testbench once it is built, or settle them
        if log is None:
            for test in groups[key]:
                report("verilator", test, None, "not built after the first failure", None, None)
        elif binary:
            print("built %s %s (%.1f s, %.1f s processor)" % (key[0].relative_to(ROOT), key[1], seconds, cpu),
                  flush=True)
            for test in groups[key]:
                queue_test("verilator", test, binary)
        else:
            print("BUILD FAILED %s %s, log %s" % (key[0].relative_to(ROOT), key[1], log), flush=True)
            for test in groups[key]:
                report("verilator", test, False, "build failed", None, None)

    # Build first the testbenches whose build and longest test take longest, and queue their tests as
    # each build ends
    groups = collections.defaultdict(list)
    for test in tests:
        groups[(test["dir"], test["top"])].append(test)

    def chain(key):
        return build_estimate(*key) + max(estimate("verilator", t) for t in groups[key])

    if "verilator" in sims and tests and not args.quickest_first:
        keys = sorted(groups, key=lambda key: -chain(key))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // BUILD_THREADS)) as pool:
            futures = {pool.submit(build, key[0], key[1], chain(key)): key for key in keys}
            for future in concurrent.futures.as_completed(futures):
                built(futures[future], *future.result())

    # Quickest first, build one testbench at a time, the one whose build and quickest test take least
    # first, and run its tests before the next build, which a first failure can then spare
    if "verilator" in sims and tests and args.quickest_first:
        keys = sorted(groups, key=lambda key: build_estimate(*key) + min(estimate("verilator", t)
                                                                         for t in groups[key]))
        queued = 0
        for key in keys:
            built(key, *build(key[0], key[1], chain(key)))
            queued += len(groups[key])
            with progress:
                progress.wait_for(lambda: len(runs["verilator"]) - tally["verilator"]["left"] >= queued)

    done.wait()
    for _ in threads:
        work.put((float("inf"), True, next(order), None, None, None))
    for thread in threads:
        thread.join()
    save_times(times)
    for sim in sims:
        counts = tally[sim]
        stopped = ", %d not run after the first failure" % counts["stopped"] if counts["stopped"] else ""
        print("%s: %d passed, %d failed, %d known failures%s, last result after %.0f s, %.0f processor seconds" % (
            sim, counts["passed"], counts["failed"], counts["known"], stopped, counts["end"], counts["cpu"]),
            flush=True)
    print("wall time %.0f s on %d jobs" % (time.time() - start, args.jobs), flush=True)
    return sum(tally[sim]["passed"] for sim in sims), sum(tally[sim]["failed"] for sim in sims)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator", help="verilator, alt, or both separated by a comma")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--suite", choices=SUITES, default="full",
                        help="full runs every test in every simulator named; ci leaves out the tests of "
                        "dv/tests/regress_only.txt and runs in the second simulator only those of "
                        "dv/tests/both_simulators_ci.txt")
    parser.add_argument("--quick-build", default="", metavar="REGEX",
                        help="build the testbenches whose top module matches REGEX without coverage and with the "
                        "C++ at -O0, which compiles faster and runs slower (the mutant rows use it)")
    parser.add_argument("--first-failure", action="store_true",
                        help="stop at the first failure that is not a time-out: start no further test or build "
                        "and kill the runs under way (the mutant rows use it)")
    parser.add_argument("--quickest-first", action="store_true",
                        help="start the quickest tests first instead of the longest, and build one testbench "
                        "at a time, running its tests before the next build")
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
