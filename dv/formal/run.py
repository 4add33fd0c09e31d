#!/usr/bin/env python3
"""Run the SymbiYosys proofs of the column in parallel and report each property."""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FORMAL = os.path.join(ROOT, "dv", "formal")
SBY_FILE = "column.sby"

# Property and size, sby task, the longest first so that few cores finish soonest
PROPERTIES = [
    ("progress class 0, 2 ports", "progress0"),
    ("exactly once, 4 ports", "once"),
    ("order, 2 ports", "order"),
    ("cut-through, 4 ports", "cut_through"),
    ("progress class 1, 2 ports", "progress1"),
    ("egress gap, 2 ports", "gap"),
]


def task_options(task):
    """Read the mode and depth of a task from the sby file."""
    mode = None
    depth = None
    with open(os.path.join(FORMAL, SBY_FILE)) as handle:
        section = None
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line:
                continue
            match = re.match(r"(?:([\w ]+):\s*)?(mode|depth)\s+(\w+)", line)
            if not match:
                continue
            tasks = match.group(1).split() if match.group(1) else None
            if tasks is not None and task not in tasks:
                continue
            if match.group(2) == "mode":
                mode = match.group(3)
            else:
                depth = int(match.group(3))
    return mode, depth


def run_task(task, build, timeout):
    """Run one sby task and return its status, wall time and CPU time."""
    workdir = os.path.join(build, task)
    log = os.path.join(build, f"{task}.log")
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", workdir, SBY_FILE, task], cwd=FORMAL,
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        expired = threading.Event()

        # Stop the whole task when its budget runs out
        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, _, usage = os.wait4(process.pid, 0)
        timer.cancel()
    elapsed = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    status = "TIMEOUT" if expired.is_set() else "ERROR"
    status_file = os.path.join(workdir, "status")
    if not expired.is_set() and os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        if words:
            status = words[0]
    return status, elapsed, cpu, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=8, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("tasks", nargs="*", help="run only these sby tasks")
    args = parser.parse_args()

    selected = [entry for entry in PROPERTIES if not args.tasks or entry[1] in args.tasks]
    os.makedirs(args.build, exist_ok=True)
    print(f"formal: {len(selected)} proofs, {args.jobs} at once, "
          f"{args.timeout} s each, logs in {args.build}", flush=True)

    start = time.time()
    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {name: pool.submit(run_task, task, args.build, args.timeout)
                   for name, task in selected}
        for name, task in selected:
            status, elapsed, cpu, log = futures[name].result()
            mode, depth = task_options(task)
            if status == "PASS" and mode == "prove":
                verdict = "proved"
            elif status == "PASS" and mode == "bmc":
                verdict = f"bounded to depth {depth}"
            elif status == "FAIL":
                verdict = f"failed, counterexample in {os.path.join(args.build, task)}"
            else:
                verdict = f"failed ({status.lower()}), see {log}"
            if not verdict.startswith(("proved", "bounded")):
                failed += 1
            print(f"formal: {name:<26} {verdict}, {elapsed:.0f} s ({cpu:.0f} s CPU)", flush=True)

    print(f"formal: {len(selected) - failed} of {len(selected)} passed in "
          f"{time.time() - start:.0f} s", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
