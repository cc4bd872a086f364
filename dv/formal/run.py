#!/usr/bin/env python3
"""Run every formal proof under dv/formal and summarize the results."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"


def read_sby(path):
    """Return the mode, depth, engine line and task count of a .sby file."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line.strip():
            sections[name].append(line.strip())
    options = dict(line.split(None, 1) for line in sections.get("options", []))
    engine = sections.get("engines", ["?"])[0]
    tasks = len(sections.get("tasks", []))
    return options.get("mode", "prove"), options.get("depth", "20"), engine, tasks


def proof_kind(mode, depth, engine):
    """Describe what a pass of this proof means."""
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if engine.startswith("abc pdr"):
        return "unbounded (pdr)"
    return f"unbounded (k-induction, depth {depth})"


def run_one(sby, timeout, tasks, task_jobs):
    """Run one proof, every task of it, and return its status and time."""
    work = BUILD / sby.stem
    start = time.monotonic()
    if tasks:
        command = ["sby", "-f", "-j", str(task_jobs), "--prefix", str(work), sby.name]
    else:
        command = ["sby", "-f", "-d", str(work), sby.name]
    # Run in its own process group so that a time-out also stops the solvers
    process = subprocess.Popen(command, cwd=sby.parent, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.communicate()
        return "TIMEOUT", time.monotonic() - start, ""
    seconds = time.monotonic() - start
    # Pass only when every task passed
    done = [match.group(1) for match in re.finditer(r"DONE \((\w+), rc=\d+\)", output)]
    status = "ERROR"
    if done and len(done) >= max(1, tasks):
        failing = [value for value in done if value != "PASS"]
        status = failing[0] if failing else "PASS"
    failed = [line.split("summary:", 1)[1].strip() for line in output.splitlines()
              if "failed assertion" in line]
    return status, seconds, "\n".join(failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", default="", help="regular expression on proof names")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at once")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    proofs = sorted(path for path in FORMAL.glob("*/*.sby") if re.search(args.filter, path.stem))
    if not proofs:
        print("no proof matched")
        return 1

    kinds = {}
    tasks = {}
    for sby in proofs:
        mode, depth, engine, tasks[sby] = read_sby(sby)
        kinds[sby] = proof_kind(mode, depth, engine)
        count = f", {tasks[sby]} tasks" if tasks[sby] else ""
        print(f"running {sby.stem}: {engine}, {kinds[sby]}{count}", flush=True)

    # Run the proofs and report each as it ends
    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {
            pool.submit(run_one, sby, args.timeout, tasks[sby], max(1, args.jobs)): sby
            for sby in proofs
        }
        for future in concurrent.futures.as_completed(futures):
            sby = futures[future]
            status, seconds, detail = future.result()
            if status == "PASS":
                passed += 1
            else:
                failed += 1
            print(f"  {sby.stem}: {status} in {seconds:.0f} s ({kinds[sby]})", flush=True)
            if detail:
                print("  " + detail.replace("\n", "\n  "), flush=True)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
