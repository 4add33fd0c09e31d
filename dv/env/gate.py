#!/usr/bin/env python3
"""Simulate the synthesized netlist in Icarus Verilog with the ASAP7 cell models."""

import argparse
import glob
import os
import sys
import time

from cocotb_tools import runner as cocotb_runner

from run import results

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DV = os.path.join(ROOT, "dv")
TOPLEVEL = "mcq_gate_tb"

# The reset test comes first, because it needs the state left unknown at time zero
TESTS = ("test_gate_reset", "test_smoke", "test_gang_smoke")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", help="unit netlists")
    parser.add_argument("--ports", type=int, default=4)
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "gate"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)

    # Collect the netlists, the macro model and the cell models
    cells = os.path.join(args.flow_home, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(cells, "*RVT*.v")))
    models.append(os.path.join(cells, "empty.v"))
    sources = [os.path.abspath(path) for path in args.netlists] + models + [
        os.path.join(ROOT, "rtl", "common", "fakeregfile_128x64.v"),
        os.path.join(DV, "tb", "mcq_gate_tb.v"),
    ]
    missing = [path for path in sources if not os.path.exists(path)]
    for path in missing:
        print(f"gate: {path} does not exist", flush=True)
    if missing or len(models) < 2:
        print("gate: FAILED, sources missing", flush=True)
        return 1

    os.environ["PYTHONPATH"] = os.pathsep.join(
        [os.path.join(DV, "env"), os.path.join(DV, "tests")] + sys.path[1:])
    sys.path[0:0] = [os.path.join(DV, "env"), os.path.join(DV, "tests")]

    # Compile, unless the build is newer than every source
    print(f"gate: compiling {len(args.netlists)} netlists and {len(models)} cell model files "
          f"in {build_dir}", flush=True)
    start = time.time()
    sim = cocotb_runner.get_runner("icarus")
    sim.build(
        sources=sources,
        hdl_toplevel=TOPLEVEL,
        includes=[os.path.join(ROOT, "rtl", "include")],
        defines={"MCQ_NUM_PORTS": args.ports},
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    print(f"gate: compiled in {time.time() - start:.0f} s", flush=True)

    # Run the tests in one simulation
    start = time.time()
    xml = os.path.join(build_dir, "results.xml")
    if os.path.exists(xml):
        os.remove(xml)
    try:
        sim.test(
            test_module=",".join(TESTS),
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=build_dir,
            results_xml=xml,
            seed=args.seed,
            extra_env={"MCQ_NUM_PORTS": str(args.ports)},
        )
    except Exception as error:
        print(f"gate: simulation ended with {error}", flush=True)
    print(f"gate: simulated in {time.time() - start:.0f} s", flush=True)

    passed, failed, _ = results(xml)
    for name in passed:
        print(f"gate: PASS  {name}")
    for name in failed:
        print(f"gate: FAIL  {name}")
    ran = {name.split(".")[-1] for name in passed + failed}
    for module in TESTS:
        if not any(name.startswith(module + ".") or name.split(".")[0] == module
                   for name in passed + failed):
            print(f"gate: FAIL  {module} (no result)")
            failed.append(module)
    if not ran or failed:
        print(f"gate: FAILED, {len(passed)} passed, {len(failed)} failed")
        return 1
    print(f"gate: passed, {len(passed)} tests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
