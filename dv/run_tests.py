#!/usr/bin/env python3
"""Test runner: builds each testbench once per simulator and runs its listed tests."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("XT_BUILD", ROOT / "build")).resolve()
KNOWN = ROOT / "dv" / "tests" / "known_failing.txt"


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
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "-j", "4",
           "-CFLAGS", "-O1", "--top-module", top, "-Mdir", str(obj), "-f", str(folder / "files.f")]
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
            # Drop the data of an earlier run so that a crash leaves none to merge
            (work / "coverage.dat").unlink(missing_ok=True)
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


def run_suite(args, sim):
    tests = discover(args.filter)
    known = known_failing()
    print("running %d tests on %s" % (len(tests), sim), flush=True)
    binaries = {}
    passed = failed = known_count = 0
    if sim == "verilator":
        builds = sorted({(t["dir"], t["top"]) for t in tests})
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 4)) as pool:
            futures = {pool.submit(build_verilator, d, top, args.coverage): (d, top) for d, top in builds}
            for future in concurrent.futures.as_completed(futures):
                key = futures[future]
                binary, log = future.result()
                binaries[key] = binary
                print("built %s %s" % (key[0].relative_to(ROOT), key[1]) if binary else
                      "BUILD FAILED %s %s, log %s" % (key[0].relative_to(ROOT), key[1], log), flush=True)

    def job(test):
        binary = binaries.get((test["dir"], test["top"]))
        if sim == "verilator" and binary is None:
            return test, False, "build failed"
        return (test,) + run_one(test, binary, sim, args.timeout, args.coverage)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, info in pool.map(job, tests):
            if ok:
                passed += 1
                print("PASS %s %s (%s)" % (sim, test["name"], info), flush=True)
            elif test["name"] in known:
                known_count += 1
                print("KNOWN FAIL %s %s (listed in known issues; %s)" % (sim, test["name"], info), flush=True)
            else:
                failed += 1
                print("FAIL %s %s (%s)" % (sim, test["name"], info), flush=True)
    print("%s: %d passed, %d failed, %d known failures" % (sim, passed, failed, known_count), flush=True)
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator", help="verilator, alt, or both separated by a comma")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()
    total_passed = total_failed = 0
    for sim in args.sim.split(","):
        if sim not in ("verilator", "alt"):
            parser.error("unknown simulator " + sim)
        if sim == "alt" and not os.environ.get("XT_ALT_SIM"):
            print("no simulator command in XT_ALT_SIM")
            total_failed += 1
            continue
        passed, failed = run_suite(args, sim)
        total_passed += passed
        total_failed += failed
    print("%d passed, %d failed" % (total_passed, total_failed))
    return 0 if total_failed == 0 and total_passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
