#!/usr/bin/env python3
"""Run every formal proof under dv/formal in parallel and summarize the results."""

import argparse
import json
import os
import pathlib
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import cores  # noqa: E402
from run_tests import read_rules  # noqa: E402

FORMAL = ROOT / "dv" / "formal"
BUILD = pathlib.Path(os.environ.get("XT_BUILD", ROOT / "build")).resolve() / "formal"
TIMES = BUILD / "times.json"
REGRESS_ONLY = FORMAL / "regress_only.txt"

# Processor seconds of a task of each proof, or of one named task, from make formal on two cores of a loaded
# machine, which order a clone that has no times.json of its own
TASK_SECONDS = {"jump": 307, "seq_excise_cover": 142, "mem_read/error": 118, "ingress_small": 93, "ingress": 43,
                "seq_states": 37, "rec_fifo": 36, "trk_fifo": 30, "seq_banks": 24, "mem_read": 24, "trk_gen": 17,
                "mem_access": 16, "seq_visits": 14, "seq_excise": 5}


def regress_only(names):
    """Return the reason of each proof of regress_only.txt, whose lines give a regular expression and a reason."""
    reasons = {}
    for pattern, reason in read_rules(REGRESS_ONLY, names, "proof"):
        for name in names:
            if pattern.fullmatch(name):
                reasons.setdefault(name, reason)
    return reasons


def read_sby(path):
    """Return the mode, depth, engine line and task names of a .sby file."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            sections[name].append(line.strip())
    options = dict(line.split(None, 1) for line in sections.get("options", []))
    engine = sections.get("engines", ["?"])[0]
    tasks = [line.split()[0] for line in sections.get("tasks", [])]
    return options.get("mode", "prove"), options.get("depth", "20"), engine, tasks


def proof_kind(mode, depth, engine):
    """Describe what a pass of this proof means."""
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    if engine.startswith("abc") and engine.split()[-1] == "pdr":
        return "unbounded (pdr)"
    return f"unbounded (k-induction, depth {depth})"


class Slots:
    """Counting semaphore that hands out several slots at once, and takes them from the CI run's broker."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.cond = threading.Condition()

    def take(self, count, seconds):
        count = min(count, self.total)
        with self.cond:
            while self.free < count:
                self.cond.wait()
            self.free -= count
        return count, cores.take(count, seconds)

    def give(self, taken):
        count, handle = taken
        cores.give(handle)
        with self.cond:
            self.free += count
            self.cond.notify_all()


def child_env():
    """Environment of the solvers: a short TMPDIR, because abc can stall on a long one."""
    env = dict(os.environ)
    if len(env.get("TMPDIR", "")) > 40 or not env.get("TMPDIR"):
        env["TMPDIR"] = "/tmp"
    return env


def run_task(unit, timeout):
    """Run one task of one proof and return its status, wall and processor seconds, and failed assertions."""
    sby, task = unit["sby"], unit["task"]
    work = BUILD / sby.parent.name
    work.mkdir(parents=True, exist_ok=True)
    # Give every task a folder and a status database of its own, because tasks
    # that share one through --prefix remove it under each other
    command = ["sby", "-f", "-d", str(work / (f"{sby.stem}_{task}" if task else sby.stem)), sby.name]
    if task:
        command.append(task)
    start = time.monotonic()
    # Run in its own process group so that a time-out also stops the solvers
    with tempfile.TemporaryFile() as log:
        process = subprocess.Popen(command, cwd=sby.parent, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=child_env())

        # Reap the task here, because only wait4 gives its processor time
        while True:
            pid, _, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                return "TIMEOUT", time.monotonic() - start, 0.0, ""
            time.sleep(0.2)
        process.returncode = 0
        log.seek(0)
        output = log.read().decode(errors="replace")
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = done[-1] if done else "ERROR"
    failed = [line.split("summary:", 1)[1].strip() for line in output.splitlines()
              if "summary:" in line and "failed assertion" in line]
    if status != "PASS" and not failed:
        failed = [line.strip() for line in output.splitlines()
                  if "ERROR" in line or "Error" in line][-3:]
    return status, seconds, cpu, "\n".join(failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", default="", help="regular expression on proof names")
    parser.add_argument("--suite", choices=("full", "ci"), default="full",
                        help="full runs every proof, ci leaves out the proofs of dv/formal/regress_only.txt")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores that the proofs may take at once")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    proofs = sorted(path for path in FORMAL.glob("*/*.sby") if re.search(args.filter, path.stem))
    if args.suite == "ci":
        left_out = regress_only([path.stem for path in FORMAL.glob("*/*.sby")])
        for path in proofs:
            if path.stem in left_out:
                print(f"proof {path.stem}: regress only ({left_out[path.stem]})", flush=True)
        proofs = [path for path in proofs if path.stem not in left_out]
    if not proofs:
        print("no proof matched")
        return 1

    # List every task of every proof
    history = json.loads(TIMES.read_text()) if TIMES.exists() else {}
    kinds = {}
    units = []
    for sby in proofs:
        mode, depth, engine, tasks = read_sby(sby)
        kinds[sby.stem] = (engine, proof_kind(mode, depth, engine), len(tasks))
        count = f", {len(tasks)} tasks" if tasks else ""
        print(f"proof {sby.stem}: {engine}, {kinds[sby.stem][1]}{count}", flush=True)
        for task in tasks or [None]:
            name = f"{sby.stem}/{task}" if task else sby.stem
            # Without a timing from an earlier run, take the committed one. A k-induction task runs its
            # base case and its step at once, but the two keep only about 1.2 to 1.7 cores busy, so every
            # task takes one slot.
            guess = TASK_SECONDS.get(name, TASK_SECONDS.get(sby.stem, 300.0))
            units.append({"sby": sby, "task": task, "name": name, "slots": 1, "expect": history.get(name, guess)})

    # Start the longest tasks first so that the short ones fill in around them
    units.sort(key=lambda unit: -unit["expect"])
    print(f"running {len(units)} tasks on {args.jobs} cores", flush=True)

    slots = Slots(max(1, args.jobs))
    lock = threading.Lock()
    results = {}
    wall_start = time.monotonic()

    def worker(unit, taken):
        try:
            begin = time.monotonic() - wall_start
            status, seconds, cpu, detail = run_task(unit, args.timeout)
        finally:
            slots.give(taken)
        with lock:
            results[unit["name"]] = (unit["sby"].stem, status, seconds, begin, begin + seconds, cpu)
            print(f"  {unit['name']}: {status} in {seconds:.0f} s, {cpu:.0f} s processor", flush=True)
            if detail:
                print("    " + detail.replace("\n", "\n    "), flush=True)

    # Start each task in turn once it has its cores
    threads = []
    for unit in units:
        taken = slots.take(unit["slots"], unit["expect"])
        thread = threading.Thread(target=worker, args=(unit, taken))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    wall = time.monotonic() - wall_start

    # Summarize each proof over its tasks
    passed = 0
    failed = 0
    summary = {}
    print("summary:")
    for sby in proofs:
        rows = [value for value in results.values() if value[0] == sby.stem]
        statuses = {row[1] for row in rows}
        status = "PASS" if statuses == {"PASS"} else "/".join(sorted(statuses - {"PASS"}))
        span = max(row[4] for row in rows) - min(row[3] for row in rows)
        work = sum(row[2] for row in rows)
        cpu = sum(row[5] for row in rows)
        engine, kind, tasks = kinds[sby.stem]
        if status == "PASS":
            passed += 1
        else:
            failed += 1
        summary[sby.stem] = {"status": status, "kind": kind, "engine": engine, "tasks": tasks,
                             "wall": round(span), "task_seconds": round(work), "cpu_seconds": round(cpu)}
        print(f"  {sby.stem}: {status}, {kind}, {engine}, {round(span)} s wall"
              + (f", {tasks} tasks, {round(work)} s of task time" if tasks else ""), flush=True)

    # Keep the task times to order the next run
    history.update({name: round(value[2], 1) for name, value in results.items() if value[1] == "PASS"})
    TIMES.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    (BUILD / "summary.json").write_text(json.dumps({"wall": round(wall), "jobs": args.jobs,
                                                    "proofs": summary}, indent=1) + "\n")
    total_cpu = sum(value[5] for value in results.values())
    print(f"total wall time {wall:.0f} s on {args.jobs} cores, {total_cpu:.0f} processor seconds")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
