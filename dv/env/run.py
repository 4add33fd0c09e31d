#!/usr/bin/env python3
"""Build the Verilator model once per port count and run top-level test modules."""

import argparse
import os
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor

import cocotb_tools.config
from cocotb_tools import runner as cocotb_runner

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DV = os.path.join(ROOT, "dv")
TOPLEVEL = "mcq_tb"
PLANES_TOPLEVEL = "mcq_planes_tb"


def plane_count(size):
    """Planes of a size such as 4x4 (4 ports on each of 4 planes), 1 for a single switch."""
    return int(size.partition("x")[2] or 1)


def port_count(size):
    return int(size.partition("x")[0].rstrip("m"))


def toplevel(size):
    return PLANES_TOPLEVEL if plane_count(size) > 1 else TOPLEVEL


def expand(path, sources, includes):
    """Read a Verilator file list, relative to the repository root."""
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                includes.append(os.path.join(ROOT, line[len("+incdir+"):]))
            elif line.startswith("-f "):
                expand(line[3:].strip(), sources, includes)
            else:
                sources.append(os.path.join(ROOT, line))


# Build products that a model copies from an identical block of another build
SHARED_PRODUCTS = (".o", ".a", ".d", ".gch")


def generated(folder):
    """Return {name: content} of the C++ that Verilator wrote into folder."""
    found = {}
    for name in os.listdir(folder):
        if name.endswith((".cpp", ".h")):
            with open(os.path.join(folder, name), "rb") as handle:
                found[name] = handle.read()
    return found


def share_blocks(build_dir, other):
    """Copy the compiled blocks of another build whose C++ is identical to this one's.

    The top and each hierarchical block are compared alone, so a change in
    one block leaves the others shared. The copies are newer than the C++,
    so make does not compile them again.
    """
    folders = [""] + sorted(name for name in os.listdir(build_dir)
                            if os.path.isdir(os.path.join(build_dir, name, ""))
                            and name.startswith("V"))
    for folder in folders:
        mine = os.path.join(build_dir, folder)
        theirs = os.path.join(other, folder)
        if not os.path.isdir(theirs) or generated(mine) != generated(theirs):
            continue
        products = [name for name in os.listdir(theirs) if name.endswith(SHARED_PRODUCTS)]
        if not products:
            continue
        for name in products:
            shutil.copyfile(os.path.join(theirs, name), os.path.join(mine, name))
        print(f"run: {folder or 'top'} shares {len(products)} compiled files with {other}",
              flush=True)


def build(size, build_root, jobs, coverage=False, runtime=None, verilate_only=False,
          share_from=None):
    # A size ending in m builds the RAM wrapper with the register-file macros
    ports = port_count(size)
    planes = plane_count(size)
    top = toplevel(size)
    macros = ["+define+MCQ_RAM_MACROS"] if size.endswith("m") else []
    harness = [os.path.join(DV, "tb", "mcq_tb.vlt"), os.path.join(DV, "tb", "mcq_hier.vlt")]
    if planes not in (1, 2, 4):
        raise SystemExit(f"run: size {size} names {planes} planes, the harness has 2 or 4")
    if planes > 1:
        if planes == 4:
            macros.append("+define+MCQ_PLANES_4")
        harness.append(os.path.join(DV, "tb", "mcq_planes_tb.vlt"))
    sources = []
    includes = []
    expand("rtl/mcq.f", sources, includes)
    expand("rtl/check/check.f", sources, includes)
    missing = [path for path in sources if not os.path.exists(path)]
    for path in missing:
        print(f"run: listed file {os.path.relpath(path, ROOT)} does not exist", flush=True)
    if missing:
        raise SystemExit("run: file lists name missing files")
    sources.append(os.path.join(DV, "tb", "mcq_tb.sv"))
    if planes > 1:
        sources.append(os.path.join(DV, "tb", "mcq_planes_tb.sv"))
    build_dir = os.path.join(build_root, f"p{size}" + ("_cov" if coverage else ""))
    binary = os.path.join(build_dir, top)
    inputs = sources + [os.path.join(ROOT, "rtl/include/mcq_defs.vh")] + harness
    newest = max(os.path.getmtime(path) for path in inputs)
    if os.path.exists(binary) and os.path.getmtime(binary) > newest:
        print(f"run: model for {describe(size)} is up to date in {build_dir}", flush=True)
        return build_dir
    # Build without --public-flat-rw, so only the harness signals stay visible
    # and Verilator can optimize the design itself. Sources are named relative
    # to the repository, so two copies of the tree generate identical C++.
    share = cocotb_tools.config.share_dir
    libs = cocotb_tools.config.libs_dir
    os.makedirs(build_dir, exist_ok=True)
    verilate = [
        "verilator", "-cc", "--exe", "--hierarchical", "-Mdir", os.path.relpath(build_dir, ROOT),
        "--top-module", top,
        "--vpi", "--prefix", "Vtop", "-o", top,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        "--assert", "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--output-split", "20000", "--timescale", "1ns/1ps",
        "--unroll-count", "256",
        f"+define+MCQ_NUM_PORTS={ports}",
    ] + macros + (["--coverage-line", "--coverage-user"] if coverage else []) + [
        f"+incdir+{os.path.relpath(path, ROOT)}" for path in includes] + [
        os.path.relpath(path, ROOT) for path in harness] + [
        os.path.join(str(share), "lib", "verilator", "verilator.cpp"),
    ] + [os.path.relpath(path, ROOT) for path in sources]
    print(f"run: building the model for {describe(size)} in {build_dir}", flush=True)
    start = time.time()
    makefile = os.path.join(build_dir, "Vtop.mk")
    if os.path.exists(makefile) and os.path.getmtime(makefile) > newest:
        print("run: the verilated model is up to date", flush=True)
    else:
        subprocess.run(verilate, check=True, cwd=ROOT)
    middle = time.time()
    print(f"run: verilated in {middle - start:.0f} s", flush=True)
    if verilate_only:
        return build_dir

    # Reuse what another build compiled
    if share_from:
        share_blocks(build_dir, os.path.join(share_from, os.path.basename(build_dir)))
    if runtime and os.path.isdir(runtime):
        for name in sorted(os.listdir(runtime)):
            if name.endswith(".o"):
                shutil.copyfile(os.path.join(runtime, name), os.path.join(build_dir, name))
        print(f"run: run-time objects copied from {runtime}", flush=True)
    # Optimize the per-cycle code only. The settle and constructor code runs
    # once, and GCC takes many minutes on its largest function at -O1.
    subprocess.run(["make", "-j", str(jobs), "-C", build_dir, "-f", "Vtop.mk", "OPT_FAST=-O1",
                    "OPT_SLOW=-O0"], check=True, stdout=subprocess.DEVNULL)
    print(f"run: built the model for {describe(size)} in {time.time() - start:.0f} s "
          f"(C++ {time.time() - middle:.0f} s)", flush=True)
    return build_dir


def describe(size):
    if plane_count(size) > 1:
        return f"{plane_count(size)} planes of {port_count(size)} ports"
    return f"{size[:-1]} ports with the RAM macros" if size.endswith("m") else f"{size} ports"


def results(path):
    passed, failed, xfail = [], [], []
    if not os.path.exists(path):
        return passed, failed, xfail
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(name)
        elif case.find("skipped") is not None:
            failed.append(name + " (skipped)")
        else:
            passed.append(name)
    return passed, failed, xfail


def log_folder(module, seed, default_seed):
    return module if seed == default_seed else f"{module}-seed{seed}"


def run_one(module, size, build_dir, seed, logs, folder, test_filter=None):
    """Run one test module in this process and leave its results file."""
    test_dir = os.path.join(build_dir, logs, folder)
    sim = cocotb_runner.get_runner("verilator")
    sim.test(
        test_module=module,
        hdl_toplevel=toplevel(size),
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=os.path.join(test_dir, "results.xml"),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"MCQ_NUM_PORTS": str(port_count(size)),
                   "MCQ_NUM_PLANES": str(plane_count(size))},
        test_filter=test_filter,
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="+",
                        help="module, module:ports or module:ports:seed, ports with m for the RAM macros")
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "dv"))
    parser.add_argument("--ports", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", default="", help="comma-separated seeds, each run on every "
                        "module without a seed of its own")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs")
    parser.add_argument("--parallel", type=int, default=1, help="test modules run at once")
    parser.add_argument("--logs", default="run", help="folder of the logs in each build")
    parser.add_argument("--coverage", default="", metavar="PORTS,...",
                        help="port counts built with line and cover-point coverage")
    parser.add_argument("-k", "--filter", help="run only the test functions this regex matches")
    parser.add_argument("--runtime", help="folder of prebuilt Verilator run-time objects")
    parser.add_argument("--verilate-only", action="store_true", help="verilate and stop")
    parser.add_argument("--build-only", action="store_true", help="build the models and stop")
    parser.add_argument("--share-from", help="build root whose identical compiled blocks are reused")
    parser.add_argument("--one", action="store_true", help=argparse.SUPPRESS)
    parser.add_argument("--build-dir", help=argparse.SUPPRESS)
    parser.add_argument("--folder", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    args.build_root = os.path.abspath(args.build_root)

    # Expand each entry to (module, ports, seed), one seed after another
    seeds = [int(seed) for seed in args.seeds.split(",") if seed] or [args.seed]
    plan = []
    for run_seed in seeds:
        for item in args.tests:
            module, _, rest = item.partition(":")
            ports, _, seed = rest.partition(":")
            ports = ports or str(args.ports)
            if not seed:
                plan.append((module, ports, run_seed))
            elif run_seed == seeds[0]:
                plan.append((module, ports, int(seed)))

    os.environ["PYTHONPATH"] = os.pathsep.join(
        [os.path.join(DV, "env"), os.path.join(DV, "tests")] + sys.path[1:])
    sys.path[0:0] = [os.path.join(DV, "env"), os.path.join(DV, "tests")]

    if args.one:
        module, ports, seed = plan[0]
        run_one(module, ports, args.build_dir, seed, args.logs, args.folder or module, args.filter)
        return 0

    from expected_failures import EXPECTED_FAILURES

    # Build each size once
    covered = {size for size in args.coverage.split(",") if size}
    # Build the sizes side by side, so that the small models are ready while
    # the 32-port model compiles
    sizes = []
    for _, ports, _ in plan:
        if ports not in sizes:
            sizes.append(ports)
    with ThreadPoolExecutor(max_workers=len(sizes)) as pool:
        futures = {ports: pool.submit(build, ports, args.build_root, args.jobs, ports in covered,
                                      args.runtime, args.verilate_only, args.share_from)
                   for ports in sizes}
        builds = {ports: future.result() for ports, future in futures.items()}
    if args.verilate_only or args.build_only:
        return 0

    # Start the modules, each in its own process with its own log
    began = time.time()
    pending = list(plan)
    running = []
    finished = []
    while pending or running:
        while pending and len(running) < args.parallel:
            module, ports, seed = pending.pop(0)
            folder = log_folder(module, seed, args.seed)
            test_dir = os.path.join(builds[ports], args.logs, folder)
            xml = os.path.join(test_dir, "results.xml")
            log_path = os.path.join(test_dir, "log.txt")
            try:
                os.makedirs(test_dir, exist_ok=True)
                for stale in (xml, os.path.join(test_dir, "coverage.dat"),
                              os.path.join(test_dir, "testbench_events.txt")):
                    if os.path.exists(stale):
                        os.remove(stale)
                log = open(log_path, "w")
            except OSError as error:
                # Fail the module and go on, naming the cause and the free disk
                free = shutil.disk_usage(builds[ports]).free / 2**30
                bad = [f"{module} (cannot write {os.path.relpath(test_dir, ROOT)}: {error}, "
                       f"{free:.1f} GB free)"]
                finished.append((module, ports, seed, [], bad))
                print(f"run: {module} at {describe(ports)}, seed {seed}, not started: {bad[0]}",
                      flush=True)
                continue
            command = [sys.executable, os.path.abspath(__file__), "--one", "--build-dir",
                       builds[ports], "--seed", str(seed), "--logs", args.logs,
                       "--folder", folder, f"{module}:{ports}"]
            if args.filter:
                command += ["--filter", args.filter]
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
            print(f"run: {module} at {describe(ports)}, seed {seed}, log in "
                  f"{os.path.relpath(log_path, ROOT)}", flush=True)
            running.append((process, module, ports, seed, xml, log, time.time()))
        time.sleep(1)
        for entry in list(running):
            process, module, ports, seed, xml, log, start = entry
            if process.poll() is None:
                continue
            log.close()
            running.remove(entry)
            good, bad, _ = results(xml)
            if not good and not bad:
                bad = [f"{module} (no results, exit {process.returncode})"]
            finished.append((module, ports, seed, good, bad))
            print(f"run: {module} at {describe(ports)}, seed {seed}, took {time.time() - start:.0f} s, "
                  f"{len(good)} passed, {len(bad)} failed", flush=True)

    passed, failed, xfail = [], [], []
    for module, ports, seed, good, bad in finished:
        where = f"@{ports}" if seed == args.seed else f"@{ports}/seed{seed}"
        for name in good:
            short = name.split(".")[-1]
            (xfail if short in EXPECTED_FAILURES else passed).append(f"{name}{where}")
        failed.extend(f"{name}{where}" for name in bad)

    # List one line per module and seed when several seeds ran
    if len(seeds) > 1:
        print("run: ---- modules by seed ----")
        for module, ports, seed, good, bad in sorted(finished, key=lambda item: (item[2], item[0])):
            verdict = "FAIL" if bad else "PASS"
            print(f"run: seed {seed:<6} {module}:{ports:<3} {verdict}  {len(good)} passed, "
                  f"{len(bad)} failed")

    print("run: ---- top-level results ----")
    for name in passed:
        print(f"run: PASS  {name}")
    for name in xfail:
        print(f"run: XFAIL {name} ({EXPECTED_FAILURES[name.split('@')[0].split('.')[-1]]})")
    for name in failed:
        print(f"run: FAIL  {name}")
    print(f"run: {len(xfail)} expected failures, listed in the known issues")
    print(f"run: {len(passed)} passed, {len(failed)} failed")
    print(f"run: the modules took {time.time() - began:.0f} s with {args.parallel} at once")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
