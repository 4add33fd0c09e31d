#!/usr/bin/env python3
"""Place and route summary of Memmingen-CICQ."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read_text(path):
    if not path.exists():
        raise Missing(f"{path} does not exist")
    return path.read_text(errors="replace")


def read_figures(path):
    """Return the per-corner slacks and the net counts written by pnr_sta.tcl."""
    figures = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in CHECKS and len(fields) == 4 and fields[1] in CORNERS:
            if fields[2] == "none":
                raise Missing(f"{path}: no timed path for {fields[0]} at {fields[1]}")
            figures[(fields[0], fields[1])] = (float(fields[2]), int(fields[3]))
        elif fields[0] in ("routed", "unrouted") and len(fields) == 2:
            figures[fields[0]] = int(fields[1])
        else:
            raise Missing(f"{path}: unparsed line '{line}'")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in figures:
                raise Missing(f"{path}: no {check} figure at {corner}")
    for name in ("routed", "unrouted"):
        if name not in figures:
            raise Missing(f"{path}: no count of {name} nets")
    return figures


def read_area(log):
    """Return the cell area and utilization of the final report log."""
    matches = re.findall(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", read_text(log), re.M)
    if not matches:
        raise Missing(f"{log}: no design area")
    area, utilization = matches[-1]
    return float(area), float(utilization)


def read_cells(log):
    """Return the standard cells, without fill, tap and decap cells, and the macros."""
    text = read_text(log)
    start = text.rfind("Cell type report")
    if start < 0:
        raise Missing(f"{log}: no cell type report")
    counts = {}
    for line in text[start:].splitlines()[1:]:
        match = re.match(r"^\s+([A-Za-z][A-Za-z /-]*?)\s+(\d+)\s+[\d.]+\s*$", line)
        if not match:
            break
        counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise Missing(f"{log}: cell type report without a total")
    physical = sum(count for name, count in counts.items()
                   if re.match(r"(Fill|Tap|Endcap|Decap)", name, re.I))
    macros = counts.get("Macro", 0)
    return counts["Total"] - physical - macros, macros


def read_drc(reports, logs):
    """Return the router's violation count, from its report and its log."""
    log = read_text(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        raise Missing(f"{logs / '5_2_route.log'}: no violation count")
    report = reports / "5_route_drc.rpt"
    listed = 0
    if report.exists():
        listed = len(re.findall(r"^\s*violation type:", report.read_text(errors="replace"), re.M))
    elif int(counts[-1]) != 0:
        raise Missing(f"{report} does not exist")
    return max(int(counts[-1]), listed)


def read_finish(report):
    """Return the worst setup slack and the violation counts of the flow's final report.

    The flow takes the worst over both corners and reports no worst hold slack.
    """
    text = read_text(report)
    figures = {}
    match = re.search(r"^worst slack max (\S+)", text, re.M)
    if not match:
        raise Missing(f"{report}: no worst setup slack")
    figures["max"] = float(match.group(1))
    for check in ("setup", "hold"):
        match = re.search(rf"^{check} violation count (\d+)", text, re.M)
        if not match:
            raise Missing(f"{report}: no {check} violation count")
        figures[check] = int(match.group(1))
    return figures


def main():
    work = Path(sys.argv[1])
    design = sys.argv[2]
    units = sys.argv[3:]
    results = work / "results" / "asap7" / design
    reports = work / "reports" / "asap7" / design
    logs = work / "logs" / "asap7" / design

    header = ("Unit", "Cells", "Macros", "Area (um2)", "Utilization", "Setup WC (ps)",
              "Hold WC (ps)", "Setup BC (ps)", "Hold BC (ps)", "DRC", "Unrouted")
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    misses = []
    for unit in units:
        print(f"pnr summary: reading {unit}", flush=True)
        try:
            figures = read_figures(reports / unit / "corners.txt")
            area, utilization = read_area(logs / unit / "6_report.log")
            cells, macros = read_cells(logs / unit / "6_report.log")
            drc = read_drc(reports / unit, logs / unit)
            finish = read_finish(reports / unit / "6_finish.rpt")
            if not (results / unit / "6_final.odb").exists():
                raise Missing(f"{results / unit / '6_final.odb'} does not exist")
        except Missing as error:
            misses.append(f"{unit}: {error}")
            lines.append(f"| {unit} | missing |" + " |" * (len(header) - 2))
            continue

        # Collect the misses of this unit
        for check in CHECKS:
            for corner in CORNERS:
                slack, failing = figures[(check, corner)]
                if slack < 0 or failing:
                    misses.append(f"{unit}: {check} slack {slack:.1f} ps at {corner}, "
                                  f"{failing} failing endpoints")
        if drc:
            misses.append(f"{unit}: {drc} router DRC violations")
        if figures["unrouted"]:
            misses.append(f"{unit}: {figures['unrouted']} nets with no wire")
        if finish["setup"] or finish["hold"] or finish["max"] < 0:
            misses.append(f"{unit}: the flow's final report has {finish['setup']} setup and "
                          f"{finish['hold']} hold violations")

        fields = [unit, cells, macros, f"{area:.0f}", f"{utilization:.0f}%"]
        fields += [f"{figures[(check, corner)][0]:.0f}" for corner in CORNERS for check in CHECKS]
        fields += [drc, figures["unrouted"]]
        lines.append("| " + " | ".join(str(field) for field in fields) + " |")

    table = "\n".join(lines)
    (work / f"{design}_summary.md").write_text(table + "\n")
    print(table)
    for miss in misses:
        print(f"pnr summary: MISS {miss}")
    if misses:
        print(f"pnr summary: FAILED, {len(misses)} misses")
        return 1
    print(f"pnr summary: passed, {len(units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
