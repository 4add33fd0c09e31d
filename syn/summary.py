#!/usr/bin/env python3
"""Synthesis and timing summary of Memmingen-CICQ."""

import re
import sys
from pathlib import Path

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
    area = 0.0
    for line in path.read_text().splitlines():
        match = re.match(r"\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
        if match and re.search(r"_ASAP7_|^fake|^mcq_", match.group(2)):
            cells[match.group(2)] = int(match.group(1))
        match = re.search(r"Chip area for module '\\(\S+)': (\S+)", line)
        if match:
            area = float(match.group(2))
    return cells, area


def read_slacks(path):
    """Return worst slack and failing endpoints by corner, clock and check."""
    slacks = {}
    if not path.exists():
        return slacks
    for line in path.read_text().splitlines():
        _, corner, clock, check, worst, failing = line.split()
        value = None if worst == "none" else float(worst)
        slacks[(corner, clock, check)] = (value, int(failing))
    return slacks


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

    # Count cells, flops and macros per unit
    own = {}
    children = {}
    for unit in units:
        print(f"summary: reading {unit}")
        cells, area = read_stat(reports / unit / "synth_stat.txt")
        children[unit] = {n: c for n, c in cells.items() if n.startswith("mcq_")}
        macros = sum(c for n, c in cells.items() if n.startswith("fake"))
        flops = sum(c for n, c in cells.items() if n.startswith("DFF"))
        standard = sum(c for n, c in cells.items() if "_ASAP7_" in n)
        own[unit] = (standard, flops, macros, area)

    # Count the instances of every unit in the top
    instances = {unit: 0 for unit in units}

    def place(unit, count):
        instances[unit] += count
        for child, number in children.get(unit, {}).items():
            if child in instances:
                place(child, count * number)

    if "mcq_top" in instances:
        place("mcq_top", 1)

    # Build the table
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
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    totals = [0, 0, 0, 0.0]
    for unit in units:
        standard, flops, macros, area = own[unit]
        for index, value in enumerate(own[unit]):
            totals[index] += value * instances[unit]
        slacks = read_slacks(timing / f"{unit}.summary")
        fields = [unit, instances[unit], standard, flops, macros, f"{area:.0f}"]
        fields += [format_slack(slacks, key) for key in CORNER_CLOCKS]
        lines.append("| " + " | ".join(str(field) for field in fields) + " |")
    lines.append("")
    lines.append(
        f"Whole design: {totals[0]} cells, {totals[1]} flops, {totals[2]} macros, "
        f"{totals[3]:.0f} um2"
    )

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


if __name__ == "__main__":
    main()
