#!/usr/bin/env python3
# One-line RTL mutants

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
UNITS = ["common", "ingress", "xpoint", "osched", "colread", "credit", "cfg", "top"]
HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of the RTL under",
    "# build/mutants/<id>/ and run against its test, never to the product RTL.",
]
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order of kinds
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("bitand", r"(?<=\s)&(?=\s)", "|"),
    ("bitor", r"(?<=\s)\|(?=\s)", "&"),
    ("add", r"(?<=\s)\+(?=\s)", "-"),
    ("sub", r"(?<=\s)-(?=\s)", "+"),
    ("less", r"(?<=\s)<(?=\s)", "<="),
    ("greater_eq", r"(?<=\s)>=(?=\s)", ">"),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("invert_if", r"\bif \((.*)\)", None),
    ("constant", r"(?<![\w'`])(\d+)(?![\w'])", None),
    ("drop_term", r"\s&&\s+[^;&|()\s]+", ""),
]

DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg|integer|genvar|parameter|localparam|module|endmodule|`|//)")


def test_for(unit):
    if unit in ("xpoint", "osched"):
        return f"make -C dv/unit {unit}"
    return "make -C dv test"


def classify(lines):
    """Yield (index, kind) with kind 'control' inside always blocks, 'other' elsewhere."""
    depth = 0
    in_always = False
    for index, line in enumerate(lines):
        code = line.split("//")[0]
        if re.search(r"\balways\b", code):
            in_always = True
            depth = 0
        words = re.findall(r"\b(begin|end|case|endcase)\b", code)
        if in_always:
            kind = "control"
            depth += words.count("begin") + words.count("case")
            depth -= words.count("end") + words.count("endcase")
            if depth <= 0 and not re.search(r"\balways\b", code) and words:
                in_always = False
        else:
            kind = "other"
        if DECLARATION.match(line) or not code.strip():
            continue
        if kind == "control" and not re.search(r"\bif\b|\bcase\b|<=|=", code):
            continue
        yield index, kind


def mutations(line):
    found = []
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, line)
        if not match:
            continue
        if name == "invert_if":
            new = line[: match.start()] + f"if (!({match.group(1)}))" + line[match.end():]
        elif name == "constant":
            new = line[: match.start()] + str(int(match.group(1)) + 1) + line[match.end():]
        else:
            new = line[: match.start()] + replacement + line[match.end():]
        if new != line:
            found.append((name, new))
    return found


def shuffled(items, seed):
    """Shuffle once with shuf and a fixed random source."""
    rng = random.Random(seed)
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
    try:
        text = "\n".join(items) + "\n"
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=text,
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source.name)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows, notes):
    with open(TABLE, "w", encoding="utf-8") as handle:
        for line in HEADER + notes:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table()
    notes = []
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            notes = [line.rstrip("\n") for line in handle if line.startswith("# Draw")]
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for unit in args.units:
        if unit not in UNITS:
            sys.exit(f"unknown unit {unit}")
        candidates = {"control": [], "other": []}
        folder = os.path.join(REPO, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(REPO, path), encoding="utf-8") as handle:
                lines = handle.read().splitlines()
            for index, kind in classify(lines):
                if (path, str(index + 1)) in taken or not mutations(lines[index].strip()):
                    continue
                candidates[kind].append(f"{path}:{index + 1}")
        quota = {"control": (args.count + 1) // 2, "other": args.count // 2}
        for kind in ("control", "other"):
            picked = 0
            for entry in shuffled(candidates[kind], f"{args.seed}:{unit}:{kind}"):
                if picked == quota[kind]:
                    break
                path, number = entry.rsplit(":", 1)
                with open(os.path.join(REPO, path), encoding="utf-8") as handle:
                    old = handle.read().splitlines()[int(number) - 1].strip()
                choices = mutations(old)
                name, new = choices[random.Random(f"{args.seed}:{entry}").randrange(len(choices))]
                row = {
                    "id": f"m{next_id:02d}",
                    "file": path,
                    "line": number,
                    "kind": f"{kind}/{name}",
                    "old": old,
                    "new": new,
                    "test": args.test or test_for(unit),
                }
                next_id += 1
                picked += 1
                rows.append(row)
                added.append(row)
    notes.append(f"# Draw of {len(added)} rows, seed {args.seed}, units {' '.join(args.units)}")
    write_table(rows, notes)
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}")
    print(f"added {len(added)} rows to {os.path.relpath(TABLE, REPO)}")


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in ("rtl", "dv", "Makefile"):
        source = os.path.join(REPO, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name),
                            ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
        elif os.path.exists(source):
            shutil.copy(source, target)


def results_failed(folder):
    failures = 0
    found = False
    for root, _, names in os.walk(folder):
        for name in names:
            if name == "results.xml":
                found = True
                tree = ElementTree.parse(os.path.join(root, name))
                failures += len(tree.findall(".//failure")) + len(tree.findall(".//error"))
    return found, failures


def run_one(row, timeout):
    target = os.path.join(REPO, "build", "mutants", row["id"])
    copy_tree(target)
    path = os.path.join(target, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone", 0.0
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    command = row["test"].replace("make -C ", f"make -C {target}/", 1)
    command += f" BUILD={target}/build/unit"
    start = time.time()
    log = os.path.join(target, "run.log")
    with open(log, "w", encoding="utf-8") as handle:
        try:
            status = subprocess.run(
                command, shell=True, cwd=target, stdout=handle, stderr=subprocess.STDOUT,
                timeout=timeout, start_new_session=True,
            ).returncode
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - start
    elapsed = time.time() - start
    found, failures = results_failed(os.path.join(target, "build"))
    if not found:
        return "no build", elapsed
    if failures or status:
        return "killed", elapsed
    return "survived", elapsed


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    out = os.path.join(REPO, "build", "mutants")
    os.makedirs(out, exist_ok=True)
    summary = os.path.join(out, "results.tsv")
    counts = {}
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("id\tfile\tline\tresult\tseconds\n")
        for row in rows:
            print(f"{row['id']}: {row['file']}:{row['line']} {row['kind']} ...", flush=True)
            result, seconds = run_one(row, args.timeout)
            counts[result] = counts.get(result, 0) + 1
            print(f"{row['id']}: {result} in {seconds:.0f} s", flush=True)
            handle.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{result}\t{seconds:.0f}\n")
            handle.flush()
    print("summary: " + ", ".join(f"{key} {value}" for key, value in sorted(counts.items())))
    print(f"results in {os.path.relpath(summary, REPO)}")
    return 1 if counts.get("survived") else 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, default=10, help="rows per unit")
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--test", help="test command for the drawn rows")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
