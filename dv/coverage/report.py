#!/usr/bin/env python3
"""Coverage report"""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
EXCLUSIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "exclusions.txt")
LEFT_OUT = ("rtl/check/", "rtl/common/fakeregfile_128x64.v")
LIMIT = 90.0

# Testbench events with no RTL signal, counted by the testbench
TESTBENCH_POINTS = ("tb_credit_word_dropped", "tb_credit_word_corrupted", "tb_header_stamped",
                    "tb_plane_drop_counted", "tb_plane_out_of_order", "tb_residence_stamped",
                    "tb_residence_saturated", "tb_residence_commit")


def fail(message):
    print(f"coverage: FAILED: {message}", flush=True)
    sys.exit(1)


def run(command):
    # Run from the repository, which the source names in the data are relative to
    result = subprocess.run(command, capture_output=True, text=True, cwd=ROOT)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail(f"{' '.join(command[:2])} returned {result.returncode}")


def read_info(path):
    """Read an lcov file into {file: (lines {n: hits}, branches {(n, id): hits})}."""
    files = {}
    lines = branches = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            field, _, value = text.partition(":")
            if text == "end_of_record":
                lines = branches = None
            elif field == "SF":
                lines, branches = files.setdefault(value, ({}, {}))
            elif field == "DA" and lines is not None and re.fullmatch(r"\d+,\d+", value):
                line, hits = map(int, value.split(","))
                lines[line] = lines.get(line, 0) + hits
            elif field == "BRDA" and branches is not None and \
                    re.fullmatch(r"\d+,\d+,[^,]+,(\d+|-)", value):
                line, block, name, hits = value.split(",")
                key = (int(line), f"{block}.{name}")
                branches[key] = branches.get(key, 0) + (0 if hits == "-" else int(hits))
            elif field in ("TN", "BRF", "BRH", "LF", "LH") and value.strip().isdigit() or \
                    field == "TN":
                pass
            else:
                fail(f"{path} line {number} not understood: {text!r}")
    return files


def read_data(path):
    """Read the points of a data file as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = pattern.match(text)
            items = [item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]] \
                if match else []
            if not items or any(len(item) != 2 for item in items):
                fail(f"{path} line {number} not understood")
            points.append((items, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def normalize(path, out):
    """Write the points without hierarchy and parameters, so that builds merge.

    Each build names a module by its parameters and every instance by its
    path, and verilator_coverage would report the same source branch once per
    name. The points are written again under the plain module name.
    """
    with open(out, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for items, count in read_data(path):
            kept = []
            for name, value in items:
                if name == "h":
                    continue
                if name == "page":
                    value = re.sub(r"__\w+$", "", value)
                kept.append(f"\x01{name}\x02{value}")
            handle.write(f"C '{''.join(kept)}' {count}\n")


def read_points(path):
    """Sum the user cover points of a data file by name."""
    points = {}
    for items, count in read_data(path):
        fields = dict(items)
        if fields.get("t") == "user":
            if not fields.get("o"):
                fail(f"{path} has a user point without a name")
            points[fields["o"]] = points.get(fields["o"], 0) + count
    return points


def read_exclusions():
    entries = []
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            kind = fields[0]
            if kind in ("line", "branch") and len(fields) == 4 and all(fields):
                entries.append((kind, fields[1], (fields[2], None), fields[3]))
            elif kind == "block" and len(fields) == 5 and all(fields):
                entries.append((kind, fields[1], (fields[2], fields[3]), fields[4]))
            elif kind == "cover" and len(fields) == 3 and all(fields):
                entries.append((kind, fields[1], None, fields[2]))
            else:
                fail(f"{EXCLUSIONS} line {number} not understood: {text!r}")
    return entries


def unit_of(path):
    parts = path.split("/")
    return "/".join(parts[:2])


def figures(files):
    """Line and branch totals per unit, with the holes."""
    units = {}
    for path, (lines, branches) in sorted(files.items()):
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0, []])
        unit[0] += sum(1 for hits in lines.values() if hits)
        unit[1] += len(lines)
        unit[2] += sum(1 for hits in branches.values() if hits)
        unit[3] += len(branches)
        holes = sorted({line for line, hits in lines.items() if not hits} |
                       {line for (line, _), hits in branches.items() if not hits})
        if holes:
            unit[4].append(f"{os.path.basename(path)}:{','.join(map(str, holes))}")
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_units(title, units):
    print(f"coverage: {title}", flush=True)
    for unit, (lines_hit, lines, branches_hit, branches, _) in sorted(units.items()):
        print(f"coverage:   {unit:<14} lines {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
              f"   branches {branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%",
              flush=True)


def rtl_only(files):
    kept = {}
    for path, data in files.items():
        relative = os.path.relpath(os.path.join(ROOT, path), ROOT)
        if relative.startswith("rtl/") and not relative.startswith(LEFT_OUT):
            lines, branches = kept.setdefault(relative, ({}, {}))
            for line, hits in data[0].items():
                lines[line] = lines.get(line, 0) + hits
            for key, hits in data[1].items():
                branches[key] = branches.get(key, 0) + hits
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the merged data")
    parser.add_argument("--data", nargs="+", required=True, help="coverage.dat files, all needed")
    parser.add_argument("--events", nargs="*", default=[], help="testbench event files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Read each data file alone and report its units
    missing = [path for path in args.data if not os.path.isfile(path)]
    for path in missing:
        print(f"coverage: missing data file {path}", flush=True)
    if missing:
        fail(f"{len(missing)} data files missing")
    parts = []
    hit_by = {}
    for index, path in enumerate(args.data):
        part = os.path.join(args.out, f"part{index}.dat")
        info = os.path.join(args.out, f"part{index}.info")
        normalize(path, part)
        parts.append(part)
        run(["verilator_coverage", "--write-info", info, part])
        source = os.path.relpath(os.path.dirname(path), ROOT)
        print_units(f"{source}", figures(rtl_only(read_info(info))))
        for name, count in read_points(part).items():
            if count:
                hit_by.setdefault(name, []).append(os.path.basename(os.path.dirname(path)))

    # Merge, annotate and report the merged figures
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    annotate = os.path.join(args.out, "annotate")
    run(["verilator_coverage", "--write", merged] + parts)
    run(["verilator_coverage", "--write-info", info, merged])
    run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged])
    files = rtl_only(read_info(info))
    if not files:
        fail("no RTL file in the merged data")

    # Apply the exclusions, each of which must match
    exclusions = read_exclusions()
    waived_points = {}
    for kind, where, text, reason in exclusions:
        if kind == "cover":
            waived_points[where] = reason
            continue
        if where not in files:
            fail(f"exclusion names {where}, which has no coverage data")
        with open(os.path.join(ROOT, where)) as handle:
            source = handle.readlines()
        first, last = text
        numbers = [n for n, line in enumerate(source, 1) if first in line]
        if not numbers:
            fail(f"exclusion text {first!r} not found in {where}")
        if kind == "block":
            ends = [n for n, line in enumerate(source, 1) if last in line and n > numbers[0]]
            if len(numbers) != 1 or not ends:
                fail(f"exclusion block {first!r} to {last!r} not found once in {where}")
            numbers = list(range(numbers[0], ends[0] + 1))
        lines, branches = files[where]
        for number in numbers:
            if kind != "branch":
                lines.pop(number, None)
            for key in [key for key in branches if key[0] == number]:
                branches.pop(key)
        span = f"{numbers[0]}-{numbers[-1]}" if kind == "block" else ",".join(map(str, numbers))
        print(f"coverage: excluded {kind} {where}:{span} ({reason})")

    units = figures(files)
    for unit, (_, lines, _, branches, _) in units.items():
        if not lines:
            fail(f"unit {unit} has no lines left after the exclusions")
    print_units("merged, after the exclusions", units)
    for unit, (_, _, _, _, holes) in sorted(units.items()):
        for hole in holes:
            print(f"coverage:   holes {unit}: {hole}")
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"coverage: overall lines {total[0]}/{total[1]} {line_figure:.1f}%, "
          f"branches {total[2]}/{total[3]} {branch_figure:.1f}% (limit {LIMIT:.0f}%), "
          f"annotated sources in {os.path.relpath(annotate, ROOT)}", flush=True)

    # Count the cover points of the plan, declared in the cover checkers
    declared = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "check", "*_cover.sv"))):
        with open(path) as handle:
            declared += re.findall(r"^\s*(c_\w+)\s*:\s*$", handle.read(), re.M)
    if not declared:
        fail("no cover point declared in rtl/check/*_cover.sv")
    points = read_points(merged)
    for name in TESTBENCH_POINTS:
        points.setdefault(name, 0)
    for path in args.events:
        if not os.path.isfile(path):
            continue
        with open(path) as handle:
            for text in handle:
                match = re.fullmatch(r"(tb_\w+) (\d+)\n?", text)
                if not match or match.group(1) not in TESTBENCH_POINTS:
                    fail(f"{path}: line not understood: {text!r}")
                points[match.group(1)] += int(match.group(2))
                if int(match.group(2)) and os.path.basename(os.path.dirname(path)) not in \
                        hit_by.get(match.group(1), []):
                    hit_by.setdefault(match.group(1), []).append(
                        os.path.basename(os.path.dirname(path)))
    missed = []
    for name in declared + list(TESTBENCH_POINTS):
        if name not in points:
            fail(f"cover point {name} is declared but not in the data")
        count = points[name]
        state = "hit" if count else ("MISSED, excluded" if name in waived_points else "MISSED")
        print(f"coverage:   cover {name:<28} {count:9} {state:<8} {' '.join(hit_by.get(name, []))}")
        if not count and name not in waived_points:
            missed.append(name)
    for name in waived_points:
        if name not in points:
            fail(f"exclusion names cover point {name}, which does not exist")

    errors = []
    if line_figure < LIMIT:
        errors.append(f"lines {line_figure:.1f}% below {LIMIT:.0f}%")
    if branch_figure < LIMIT:
        errors.append(f"branches {branch_figure:.1f}% below {LIMIT:.0f}%")
    if missed:
        errors.append(f"cover points never hit: {', '.join(missed)}")
    if errors:
        fail("; ".join(errors))
    print("coverage: passed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
