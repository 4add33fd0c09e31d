#!/usr/bin/env python3
"""Run the SymbiYosys proofs in parallel and report each task."""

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

# Property, size, sby file and task, the longest first so that few cores finish soonest
TASKS = [
    ("progress class 0", "4 ports", "column.sby", "progress0"),
    ("progress class 1", "4 ports", "column.sby", "progress1"),
    ("egress gap", "4 ports", "column.sby", "gap"),
    ("exactly once", "4 ports", "column.sby", "once"),
    ("cut-through", "4 ports", "column.sby", "cut_through"),
    ("order", "4 ports", "column.sby", "order"),
    ("output gang sets, order and exactly once", "4 ports", "gang.sby", "output"),
    ("input gang sets", "4 ports", "gang.sby", "input"),
    ("output gang sets, induction", "4 ports", "gang.sby", "output_sets"),
    ("input gang departures, induction", "4 ports", "gang.sby", "input_departure"),
    ("crosspoint exactly once, read behind write, in-order frees", "2 classes of 4 words",
     "xpoint.sby", "prove"),
    ("crosspoint descriptor RAM lemma", "2 classes of 4 words", "xpoint.sby", "desc_ram"),
    ("crosspoint descriptor ring lemma", "2 classes of 4 words", "xpoint.sby", "desc_ring"),
    ("crosspoint descriptor read lemma", "2 classes of 4 words", "xpoint.sby", "desc_read"),
    ("scheduler progress class 0, induction", "4 ports", "osched.sby", "progress0"),
    ("scheduler progress class 0, base case", "4 ports", "osched.sby", "progress0_base"),
    ("scheduler progress class 1, induction", "4 ports", "osched.sby", "progress1"),
    ("scheduler progress class 1, base case", "4 ports", "osched.sby", "progress1_base"),
    ("scheduler order", "4 ports", "osched.sby", "order"),
    ("scheduler exactly once", "4 ports", "osched.sby", "once"),
    ("egress gap reach", "4 ports", "column.sby", "gap_cover"),
    ("order reach", "4 ports", "column.sby", "order_cover"),
    ("progress class 0 reach", "4 ports", "column.sby", "progress0_cover"),
    ("progress class 1 reach", "4 ports", "column.sby", "progress1_cover"),
    ("exactly once reach", "4 ports", "column.sby", "once_cover"),
    ("cut-through reach", "4 ports", "column.sby", "cut_through_cover"),
    ("output gang reach", "4 ports", "gang.sby", "output_cover"),
    ("input gang reach", "4 ports", "gang.sby", "input_cover"),
    ("crosspoint harness reach", "2 classes of 4 words", "xpoint.sby", "cover"),
    ("scheduler harness reach", "4 ports", "osched.sby", "cover"),
]


class TaskSettings:
    """Mode, depth and engine of one task as its sby file gives them."""

    def __init__(self, sby_file, task):
        self.mode = None
        self.depth = None
        self.engine = None
        tags = {task}
        sections = {}
        section = None
        skipping = False
        with open(os.path.join(FORMAL, sby_file)) as handle:
            lines = [line.rstrip("\n") for line in handle]

        # Collect the tags of the task
        for line in lines:
            if line.startswith("["):
                section = line.strip()
                continue
            if section == "[tasks]" and line.strip() and not line.startswith("#"):
                # Either "task tag ..." or "task ... : tag ..."
                if ":" in line:
                    names, _, rest = line.partition(":")
                    names, rest = names.split(), rest.split()
                else:
                    words = line.split()
                    names, rest = words[:1], words[1:]
                if task in names:
                    tags.update(rest)

        # Keep the lines of each section that belong to the task
        section = None
        for line in lines:
            if line.startswith("["):
                section = line.strip()
                skipping = False
                continue
            if section == "[tasks]":
                continue
            if line.strip() == "--":
                skipping = False
                continue
            match = re.match(r"(~?)([\w.]+):(.*)$", line)
            if match and not line.startswith(" "):
                active = (match.group(2) in tags) != (match.group(1) == "~")
                if not match.group(3).strip():
                    skipping = not active
                    continue
                if not active:
                    continue
                line = match.group(3).strip()
            if skipping or not line.strip() or line.lstrip().startswith("#"):
                continue
            sections.setdefault(section, []).append(line.strip())

        for line in sections.get("[options]", []):
            words = line.split()
            if words[0] == "mode":
                self.mode = words[1]
            elif words[0] == "depth":
                self.depth = int(words[1])
        engines = sections.get("[engines]", [])
        self.engine = " / ".join(engines) if engines else None


def task_key(sby_file, task):
    """Name a task by its sby file and task, such as xpoint:prove."""
    return f"{os.path.splitext(sby_file)[0]}:{task}"


def run_task(sby_file, task, build, timeout):
    """Run one sby task and return its status, wall time, CPU time, log and folder."""
    name = task_key(sby_file, task).replace(":", "_")
    workdir = os.path.join(build, name)
    log = os.path.join(build, f"{name}.log")
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", workdir, sby_file, task], cwd=FORMAL,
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
    return status, elapsed, cpu, log, workdir


def read_log(log):
    """Return the log text of a task, or an empty string."""
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as handle:
        return handle.read()


def short_name(name):
    """Drop the hierarchy from a property name."""
    return name.rsplit(".", 1)[-1]


def verdict_of(settings, status, log, workdir):
    """Name the result of a task and say whether it passed."""
    text = read_log(log)
    if settings.mode == "cover":
        reached = {}
        for step, name in re.findall(r"Reached cover statement in step (\d+) at [^:]+: (\S+)", text):
            reached.setdefault(short_name(name), int(step))
        unreached = sorted({short_name(name) for name in
                            re.findall(r"Unreached cover statement at [^:]+: (\S+)", text)})
        steps = ", ".join(f"{name} {step}" for name, step in sorted(reached.items(),
                                                                    key=lambda item: item[1]))
        if status == "PASS" and reached and not unreached:
            return f"covered ({steps})", True
        if status == "FAIL" and unreached:
            return f"failed, not reached: {', '.join(unreached)}", False
    elif status == "PASS" and settings.mode == "prove":
        return "proved", True
    elif (status == "UNKNOWN" and settings.mode == "prove" and "--induction" in (settings.engine or "")
          and re.search(r"returned pass for induction", text)):
        # An induction-only task proves nothing alone. Its base case is a task of
        # its own, listed beside it, and both must pass.
        return "induction step passed", True
    elif status == "PASS" and settings.mode == "bmc":
        return f"bounded to depth {settings.depth}", True
    elif status == "FAIL":
        failures = sorted({(short_name(name), int(step)) for name, step in
                           re.findall(r"failed assertion (\S+) at \S+ step (\d+)", text)},
                          key=lambda item: item[1])
        names = ", ".join(f"{name} at step {step}" for name, step in failures) or "an assertion"
        return f"failed, {names}, trace in {workdir}", False
    return f"failed ({status.lower()}), see {log}", False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=3, help="tasks run at once")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per task")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("tasks", nargs="*",
                        help="run only these tasks, by task (order) or file and task (xpoint:prove)")
    args = parser.parse_args()

    # Select the tasks and check that each one is known
    known = {entry[3] for entry in TASKS} | {task_key(entry[2], entry[3]) for entry in TASKS}
    unknown = [task for task in args.tasks if task not in known]
    if unknown:
        print(f"formal: unknown task {', '.join(unknown)}", flush=True)
        return 2
    selected = [entry for entry in TASKS if not args.tasks or entry[3] in args.tasks
                or task_key(entry[2], entry[3]) in args.tasks]
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    print(f"formal: {len(selected)} tasks, {args.jobs} at once, "
          f"{args.timeout} s each, logs in {args.build}", flush=True)

    # Run the tasks and report each one as it ends, in table order
    start = time.time()
    failed = 0
    total_cpu = 0.0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, entry[2], entry[3], args.build, args.timeout)
                   for entry in selected]
        for (name, size, sby_file, task), future in zip(selected, futures):
            status, elapsed, cpu, log, workdir = future.result()
            total_cpu += cpu
            try:
                settings = TaskSettings(sby_file, task)
            except (OSError, ValueError, IndexError) as error:
                print(f"formal: {task}: cannot read {sby_file}: {error}", flush=True)
                failed += 1
                continue
            verdict, passed = verdict_of(settings, status, log, workdir)
            if not passed:
                failed += 1
            print(f"formal: {name:<23} {size:<8} {settings.engine or '?':<16} {verdict}, "
                  f"depth {settings.depth}, {elapsed:.0f} s ({cpu:.0f} s CPU)", flush=True)

    print(f"formal: {len(selected) - failed} of {len(selected)} passed in "
          f"{time.time() - start:.0f} s ({total_cpu:.0f} s CPU)", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
