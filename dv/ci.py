#!/usr/bin/env python3
"""CI stages"""
import argparse
import heapq
import itertools
import os
import socket
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("XT_BUILD", ROOT / "build")).resolve()

# Stages: name, the stages it waits for, the priority of its slots, the slots it holds for its whole
# run (none for a stage whose runner takes a slot per job), and the processor seconds of the stages
# that wait for it. Every request for slots gives the seconds of the work it starts, and the longest
# is served first whatever its stage, so that a long build, proof or mutant row does not start at the
# end behind short work. The priority only breaks ties. The tests get a tail of about what the coverage
# report takes, because it cannot start before the last test ends.
STAGES = [
    ("lint", [], 0, 1, 0),
    ("elab", [], 0, 1, 0),
    ("test", [], 0, 0, 60),
    ("coverage", ["test"], 0, 1, 0),
    ("formal", [], 1, 0, 0),
    ("mutants", [], 2, 0, 0),
]
SUITES = {"ci": "ci", "full": "regress"}


class Broker:
    """Hands out the run's processor slots to the stages, longest work first, then by priority and order of asking."""

    def __init__(self, total, address):
        self.total = total
        self.free = total
        self.waiting = []
        self.order = itertools.count()
        self.cond = threading.Condition()
        self.server = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
        self.server.bind(address)
        self.server.listen(64)
        threading.Thread(target=self.serve, daemon=True).start()

    def serve(self):
        while True:
            client, _ = self.server.accept()
            threading.Thread(target=self.hold, args=(client,), daemon=True).start()

    def hold(self, client):
        # Keep the slots until the client closes its end, on purpose or by dying
        try:
            request = b""
            while not request.endswith(b"\n"):
                chunk = client.recv(64)
                if not chunk:
                    return
                request += chunk
            words = request.split()
            count, priority = int(words[0]), int(words[1])
            seconds = float(words[2]) if len(words) > 2 else 0.0
            count = max(1, min(count, self.total))
            self.take(count, priority, seconds)
            try:
                client.sendall(b"ok\n")
                while client.recv(64):
                    pass
            finally:
                self.give(count)
        except (OSError, ValueError):
            pass
        finally:
            client.close()

    def take(self, count, priority, seconds):
        ticket = (-seconds, priority, next(self.order))
        with self.cond:
            heapq.heappush(self.waiting, ticket)
            self.cond.wait_for(lambda: self.waiting[0] == ticket and self.free >= count)
            heapq.heappop(self.waiting)
            self.free -= count
            self.cond.notify_all()

    def give(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


def run_stage(stage, run, lock, start, results):
    """Run one make target, print its lines with the stage name in front, and keep its log."""
    name, _, priority, held, tail = stage
    broker = run["broker"]
    env = dict(os.environ, XT_CORES=run["address"], XT_CORES_PRIORITY=str(priority), XT_CORES_TAIL=str(tail))
    log_path = run["logs"] / (name + ".log")
    if held:
        # A stage that holds its slots is served before any job
        broker.take(held, priority, float("inf"))
    began = time.time()
    with lock:
        print("[%s] started at %.0f s" % (name, began - start), flush=True)
    cpu = 0.0
    try:
        with open(log_path, "w") as log:
            command = ["make", "--no-print-directory", name, "SUITE=" + run["suite"]]
            process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                       text=True, errors="replace")
            for line in process.stdout:
                log.write(line)
                with lock:
                    sys.stdout.write("[%s] %s" % (name, line))
                    sys.stdout.flush()

            # Reap make here, because only wait4 gives the processor time of the stage and all it waited for
            _, raw, usage = os.wait4(process.pid, 0)
            process.returncode = status = os.waitstatus_to_exitcode(raw)
            cpu = usage.ru_utime + usage.ru_stime
    except OSError as error:
        # A stage that cannot start fails
        with lock:
            print("[%s] could not start: %s" % (name, error), flush=True)
        status = 127
    finally:
        if held:
            broker.give(held)
    ended = time.time()
    results[name] = (status, began - start, ended - start, cpu, log_path)
    with lock:
        print("[%s] %s at %.0f s after %.0f s, %.0f processor seconds, log %s" % (
            name, "passed" if status == 0 else "FAILED (exit %d)" % status, ended - start, ended - began, cpu,
            log_path), flush=True)


def guarded(stage, run, lock, start, results):
    # A fault in the driver fails the stage instead of leaving the run waiting for it
    try:
        run_stage(stage, run, lock, start, results)
    except Exception as error:  # noqa: BLE001
        with lock:
            print("[%s] driver error: %r" % (stage[0], error), flush=True)
        results.setdefault(stage[0], (1, 0.0, time.time() - start, 0.0, None))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="processor slots of the whole run")
    parser.add_argument("--stages", default=",".join(stage[0] for stage in STAGES),
                        help="comma-separated stages to run, every stage by default")
    parser.add_argument("--suite", choices=sorted(SUITES), default="ci",
                        help="ci leaves out the regress-only tests and proofs, full (make regress) runs everything")
    args = parser.parse_args()
    chosen = args.stages.split(",")
    unknown = set(chosen) - {stage[0] for stage in STAGES}
    if unknown:
        parser.error("unknown stage " + ", ".join(sorted(unknown)))
    stages = [stage for stage in STAGES if stage[0] in chosen]
    logs = BUILD / SUITES[args.suite]
    logs.mkdir(parents=True, exist_ok=True)
    start = time.time()
    lock = threading.Lock()
    results = {}

    # Keep the broker's socket in a short path, because a Unix socket path is limited to about 100 bytes
    with tempfile.TemporaryDirectory(prefix="xt_ci_", dir="/tmp") as folder:
        address = os.path.join(folder, "cores")
        run = {"broker": Broker(max(1, args.jobs), address), "address": address, "logs": logs, "suite": args.suite}
        print("running %s of the %s suite on %d processor slots, logs in %s" % (
            ", ".join(stage[0] for stage in stages), args.suite, args.jobs, logs), flush=True)

        # Start each stage once the stages it waits for have ended, passed or not
        threads = {}
        pending = list(stages)
        while pending:
            for stage in list(pending):
                name, after = stage[:2]
                if all(before in results or before not in chosen for before in after):
                    pending.remove(stage)
                    threads[name] = threading.Thread(target=guarded, args=(stage, run, lock, start, results))
                    threads[name].start()
            time.sleep(1)
        for thread in threads.values():
            thread.join()

    # Summarize every stage
    print("%s summary:" % SUITES[args.suite])
    failed = []
    total = 0.0
    for name in (stage[0] for stage in stages):
        status, began, ended, cpu, log_path = results.get(name, (None, 0, 0, 0.0, None))
        if status != 0:
            failed.append(name)
        total += cpu
        print("  %-9s %s, %5.0f s to %5.0f s, %6.0f processor seconds, log %s" % (
            name, "passed" if status == 0 else "FAILED", began, ended, cpu, log_path), flush=True)
    print("%s: %s after %.0f s on %d slots, %.0f processor seconds" % (
        SUITES[args.suite], "every stage passed" if not failed else "failed: " + ", ".join(failed),
        time.time() - start, args.jobs, total), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
