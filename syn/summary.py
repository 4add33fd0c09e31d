#!/usr/bin/env python3
"""Synthesis and timing summary of Memmingen-CICQ."""

import re
import sys
from pathlib import Path

# Units that contain other units
PARENTS = ("mcq_column", "mcq_port", "mcq_top")

# Setup margins listed per unit, a tenth of each period in ps. Crossings are
# bounded at one core period. Only the core margin fails the run.
MARGINS = {"core_clk": 222, "link_clk": 256, "crossing": 222}

# Clocks by the unit ports that carry them
CLOCK_PORTS = {"core_clk": ("core_clk", "clk"), "link_clk": ("link_clk",)}

CORNER_CLOCKS = (
    ("slow", "core_clk", "max"),
    ("slow", "link_clk", "max"),
    ("slow", "crossing", "max"),
    ("fast", "core_clk", "min"),
    ("fast", "link_clk", "min"),
)


def read_stat(path):
    """Return cell counts by type and the area of one unit."""
    cells = {}
    area = None
    for line in path.read_text().splitlines():
        match = re.match(r"\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
        if match and re.search(r"_ASAP7_|^fake|^mcq_", match.group(2)):
            cells[match.group(2)] = int(match.group(1))
        match = re.search(r"Chip area for module '\\(\S+)': (\S+)", line)
        if match:
            area = float(match.group(2))
    return cells, area


def read_slacks(path, failures):
    """Return worst slack and failing endpoints by corner, clock and check."""
    slacks = {}
    if not path.exists():
        failures.append(f"{path} is missing")
        return slacks
    for line in path.read_text().splitlines():
        try:
            _, corner, clock, check, worst, failing = line.split()
            value = None if worst == "none" else float(worst)
            slacks[(corner, clock, check)] = (value, int(failing))
        except ValueError:
            failures.append(f"cannot read '{line}' in {path}")
            return {}
    return slacks


def read_clocks(netlist, unit):
    """Return the clocks whose ports the unit's netlist has."""
    text = netlist.read_text()
    start = text.find(f"module {unit}(")
    if start < 0:
        return []
    body = text[start : text.find("endmodule", start)]
    inputs = set(re.findall(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\w+);", body, re.M))
    return [clock for clock, names in CLOCK_PORTS.items() if inputs & set(names)]


def check_slacks(unit, slacks, clocks, failures):
    """Fail on a negative slack, a failing endpoint or a missing figure."""
    # Check every figure present
    for (corner, clock, check), (value, failing) in sorted(slacks.items()):
        name = f"{unit} {corner} {clock} {'setup' if check == 'max' else 'hold'}"
        if value is not None and value < 0:
            failures.append(f"{name}: worst slack {value:.0f} ps")
        if failing:
            failures.append(f"{name}: {failing} failing endpoints")

    # A clock port of the unit must have both checks at both corners
    for clock in clocks:
        for corner in ("slow", "fast"):
            for check in ("max", "min"):
                if slacks.get((corner, clock, check), (None, 0))[0] is None:
                    kind = "setup" if check == "max" else "hold"
                    failures.append(f"{unit} {corner} {clock} {kind}: no figure")


def read_worst_paths(path):
    """Return the start and end of the first path reported in each path group."""
    worst = {}
    if not path.exists():
        return worst
    start = end = None
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint: "):
            start = line.split(": ", 1)[1]
        elif line.startswith("Endpoint: "):
            end = line.split(": ", 1)[1]
        elif line.startswith("Path Group: ") and start and end:
            group = line.split(": ", 1)[1]
            group = "crossing" if group == "path delay" else group
            worst.setdefault(group, f"from {start} to {end}")
            start = end = None
    return worst


def format_slack(slacks, key):
    value, failing = slacks.get(key, (None, 0))
    if value is None:
        return "-"
    text = f"{value:.0f}"
    if failing:
        text += f" ({failing} failing)"
    return text


def main():
    results = Path(sys.argv[1])
    timing = Path(sys.argv[2])
    units = sys.argv[3:]
    reports = Path(str(results).replace("/results/", "/reports/"))

    # Count cells, flops and macros per unit, reading the units that contain
    # others even when they are not timed, for the instance counts
    own = {}
    children = {}
    parents_present = [unit for unit in PARENTS if (reports / unit / "synth_stat.txt").exists()]
    for unit in units + [unit for unit in parents_present if unit not in units]:
        print(f"summary: reading {unit}")
        stat = reports / unit / "synth_stat.txt"
        if not stat.exists():
            raise SystemExit(f"summary: {stat} is missing")
        cells, area = read_stat(stat)
        # A unit of wiring alone reports no area
        if area is None:
            if any("_ASAP7_" in name or name.startswith("fake") for name in cells):
                raise SystemExit(f"summary: no chip area in {stat}")
            area = 0.0
        children[unit] = {n: c for n, c in cells.items() if n.startswith("mcq_")}
        macros = sum(c for n, c in cells.items() if n.startswith("fake"))
        flops = sum(c for n, c in cells.items() if n.startswith("DFF"))
        standard = sum(c for n, c in cells.items() if "_ASAP7_" in n)
        own[unit] = (standard, flops, macros, area)

    # Count the instances of every unit in the top
    instances = {unit: 0 for unit in own}

    def place(unit, count):
        instances[unit] += count
        for child, number in children.get(unit, {}).items():
            if child in instances:
                place(child, count * number)

    if "mcq_top" in instances:
        place("mcq_top", 1)

    # Build one table of the leaf units and one of the units that contain others
    header = (
        "Unit",
        "Instances",
        "Cells",
        "Flops",
        "Macros",
        "Area (um2)",
        "Setup, core (ps)",
        "Setup, link (ps)",
        "Crossing (ps)",
        "Hold, core (ps)",
        "Hold, link (ps)",
    )
    leaves = [unit for unit in units if unit not in PARENTS]
    parents = [unit for unit in units if unit in PARENTS]
    lines = []
    totals = [0, 0, 0, 0.0]
    short = []
    failures = []
    for title, group in (("Leaf units", leaves), ("Units that contain others", parents)):
        if not group:
            continue
        lines += [f"{title}:", "", "| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
        for unit in group:
            standard, flops, macros, area = own[unit]
            for index, value in enumerate(own[unit]):
                totals[index] += value * instances[unit]
            slacks = read_slacks(timing / f"{unit}.summary", failures)

            # Take the unit's clocks from its netlist, so that a figure of
            # "none" passes only for a clock that the unit has no port of
            netlist = results / unit / "1_2_yosys.v"
            clocks = read_clocks(netlist, unit) if netlist.exists() else []
            if not clocks:
                failures.append(f"no clock port of {unit} found in {netlist}")
            check_slacks(unit, slacks, clocks, failures)
            fields = [unit, instances[unit], standard, flops, macros, f"{area:.0f}"]
            fields += [format_slack(slacks, key) for key in CORNER_CLOCKS]
            lines.append("| " + " | ".join(str(field) for field in fields) + " |")
            worst = read_worst_paths(timing / f"{unit}.log")
            for clock, margin in MARGINS.items():
                value, _ = slacks.get(("slow", clock, "max"), (None, 0))
                if value is not None and value < margin:
                    short.append(
                        f"{unit} {clock} setup slack {value:.0f} ps, below {margin} ps, "
                        f"worst path {worst.get(clock, 'not in the log')}"
                    )
                    # Fail on the core margin, which the README claims
                    if clock == "core_clk":
                        failures.append(short[-1])
        lines.append("")

    # Sum the whole design, which needs every unit
    if set(PARENTS) <= set(units) and all(instances[unit] for unit in units):
        lines.append(
            f"Whole design: {totals[0]} cells, {totals[1]} flops, {totals[2]} macros, "
            f"{totals[3]:.0f} um2"
        )
    else:
        lines.append("Whole design: not summed, because not every unit was timed")
    if short:
        lines += ["", "Units below a tenth of the period as setup slack:"]
        lines += [f"- {line}" for line in short]
    else:
        lines.append("Every unit keeps a tenth of the period as setup slack")

    # Count the flops of the scheduler windows
    netlist = results / "mcq_osched" / "1_2_yosys.v"
    if netlist.exists():
        flops = re.findall(r"^\s*DFF\S+\s+(\S+)", netlist.read_text(), re.M)
        window = sum(1 for name in flops if ".u_window." in name)
        lines.append(
            f"Scheduler window flops: {window} of {len(flops)} flops in mcq_osched"
        )

    table = "\n".join(lines)
    (timing / "summary.md").write_text(table + "\n")
    print(table)

    # Fail after the table
    for line in failures:
        print(f"summary: FAILED {line}")
    if failures:
        return 1
    print("summary: every figure present, no negative slack, core setup margin kept")
    return 0


if __name__ == "__main__":
    sys.exit(main())
