#!/usr/bin/env python3
# One-line RTL mutants

import argparse
import concurrent.futures
import os
import random
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ElementTree

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
WAIVERS = os.path.join(HERE, "waivers.tsv")
PROOFS = os.path.join(HERE, "eqy")
OUT = os.path.join(REPO, "build", "mutants")
UNITS = ["common", "ingress", "xpoint", "osched", "colread", "credit", "cfg", "top", "contain", "stats"]
HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of the RTL under",
    "# build/mutants/<id>/ and run against its test, never to the product RTL.",
]
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]
COPIED = ("rtl", "dv", "sw", "Makefile")
SKIPPED = ("__pycache__", "sim_build")
MAX_JOBS = os.cpu_count() or 1

# Compile jobs of each build
BUILD_JOBS = 2

# Compile the model code of unit benches at -O1 instead of Verilator's -Os.
# The scheduler's evaluation code is one large file that takes more than
# twice as long at -Os, and a mutant's test runs for seconds only.
UNIT_BUILD = ["OPT_FAST=-O1"]

# Seconds an equivalence proof may take before it counts as not proved
PROOF_TIMEOUT = 900

# Lines either side of the recorded line searched for the old text
SEARCH_LINES = 100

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

# Top-level test module per unit, at the small build
TOP_TESTS = {
    "common": "test_traffic_set",
    "ingress": "test_errors",
    "colread": "test_traffic_set",
    "credit": "test_credit",
    "cfg": "test_smoke",
    "contain": "test_drain_basic",
    "top": "test_traffic_set",
}

# Results that leave the run failed
FAILING = ("survived", "timeout", "no build", "error")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def test_for(unit):
    if unit in ("xpoint", "osched", "stats"):
        return f"make -C dv/unit {unit}"
    return f"python3 dv/env/run.py --jobs 2 {TOP_TESTS[unit]}:4"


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


def read_notes():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        return [line.rstrip("\n") for line in handle if line.startswith(("# Draw", "# Removed"))]


def write_table(rows, notes):
    with open(TABLE, "w", encoding="utf-8") as handle:
        for line in HEADER + notes:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def read_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                mutant, reason = line.rstrip("\n").split("\t", 1)
                waivers[mutant] = reason
    return waivers


def changed_lines(path, commit):
    """Return the numbers of the lines of path added or changed since commit."""
    result = subprocess.run(
        ["git", "diff", "--no-color", "-U0", commit, "--", path],
        cwd=REPO,
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def unit_sources(unit):
    folder = os.path.join(REPO, "rtl", unit)
    return [os.path.join("rtl", unit, name) for name in sorted(os.listdir(folder))
            if name.endswith(".v")]


def changed_code(unit, commit):
    """Count the code lines of a unit added or changed since commit, less blanks and comments."""
    count = 0
    for path in unit_sources(unit):
        with open(os.path.join(REPO, path), encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        for number in changed_lines(path, commit):
            if number <= len(lines) and lines[number - 1].split("//")[0].strip():
                count += 1
    return count


def candidates_of(unit, taken, since=None):
    found = {"control": [], "other": []}
    for path in unit_sources(unit):
        with open(os.path.join(REPO, path), encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        wanted = changed_lines(path, since) if since else None
        for index, kind in classify(lines):
            if wanted is not None and index + 1 not in wanted:
                continue
            if (path, str(index + 1)) in taken or not mutations(lines[index].strip()):
                continue
            found[kind].append(f"{path}:{index + 1}")
    return found


def shares(counts, total):
    """Split total rows in proportion to counts by largest remainder.

    A unit whose exact share is half a row or more gets at least one, taken
    from the unit with the most rows.
    """
    whole = sum(counts.values())
    exact = {unit: total * count / whole for unit, count in counts.items()}
    quota = {unit: int(value) for unit, value in exact.items()}
    order = sorted(exact, key=lambda unit: (quota[unit] - exact[unit], unit))
    for unit in order[: total - sum(quota.values())]:
        quota[unit] += 1
    for unit in sorted(exact, key=lambda unit: -exact[unit]):
        if quota[unit] == 0 and exact[unit] >= 0.5:
            richest = max(quota, key=lambda other: (quota[other], exact[other]))
            quota[richest] -= 1
            quota[unit] += 1
    return {unit: rows for unit, rows in quota.items() if rows}


def draw(args):
    rows = read_table()
    notes = read_notes()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for unit in args.units:
        if unit not in UNITS:
            sys.exit(f"unknown unit {unit}")

    # Draw on changed lines in proportion to each unit's changed code, per
    # unit, or from all named units at once with --total
    split = ""
    if args.since:
        if not args.total:
            sys.exit("--since needs --total")
        counts = {unit: changed_code(unit, args.since) for unit in args.units}
        for unit in args.units:
            say(f"{unit}: {counts[unit]} code lines changed since {args.since}")
        counts = {unit: count for unit, count in counts.items() if count}
        quota = shares(counts, args.total)
        groups = [(unit, candidates_of(unit, taken, args.since), quota[unit])
                  for unit in sorted(quota, key=lambda unit: (-counts[unit], unit))]
        split = " ".join(f"{unit}:{rows}" for unit, _, rows in groups)
    elif args.total:
        pool = {"control": [], "other": []}
        for unit in args.units:
            for kind, entries in candidates_of(unit, taken).items():
                pool[kind].extend(entries)
        groups = [("+".join(args.units), pool, args.total)]
    else:
        groups = [(unit, candidates_of(unit, taken), args.count) for unit in args.units]

    # Give the odd row of each group to control and other in turn, so that
    # half of the whole draw is control logic
    added = []
    odd = 0
    for label, candidates, count in groups:
        extra = count % 2 if odd % 2 == 0 else 0
        odd += count % 2
        quota = {"control": count // 2 + extra, "other": count - count // 2 - extra}
        for kind in ("control", "other"):
            picked = 0
            for entry in shuffled(candidates[kind], f"{args.seed}:{label}:{kind}"):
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
                    "test": args.test or test_for(path.split("/")[1]),
                }
                next_id += 1
                picked += 1
                rows.append(row)
                added.append(row)
    total = f", {args.total} in all" if args.total else ""
    units = " ".join(args.units)
    if args.since:
        units = f"{split}, on lines changed since {args.since}"
    notes.append(f"# Draw of {len(added)} rows, seed {args.seed}, units {units}{total}")
    write_table(rows, notes)
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}")
    print(f"added {len(added)} rows to {os.path.relpath(TABLE, REPO)}")


def source_files():
    """Yield repository-relative paths of the files copied for a mutant."""
    for name in COPIED:
        path = os.path.join(REPO, name)
        if os.path.isfile(path):
            yield name
            continue
        for root, folders, files in os.walk(path):
            folders[:] = [folder for folder in folders if folder not in SKIPPED]
            for file in files:
                yield os.path.relpath(os.path.join(root, file), REPO)


def sync_tree(target, overrides):
    """Mirror the sources into target, writing only files whose content changed.

    Unchanged files keep their time stamps, so the builds that a run with
    --keep-builds left are reused when neither the RTL nor the mutant has
    changed.
    """
    wanted = set()
    for relative in source_files():
        wanted.add(relative)
        if relative in overrides:
            content = overrides[relative]
        else:
            with open(os.path.join(REPO, relative), "rb") as handle:
                content = handle.read()
        path = os.path.join(target, relative)
        if os.path.exists(path):
            with open(path, "rb") as handle:
                if handle.read() == content:
                    continue
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "wb") as handle:
            handle.write(content)
        shutil.copymode(os.path.join(REPO, relative), path)

    # Remove files that left the repository
    for name in COPIED:
        folder = os.path.join(target, name)
        if not os.path.isdir(folder):
            continue
        for root, folders, files in os.walk(folder):
            folders[:] = [entry for entry in folders if entry not in SKIPPED]
            for file in files:
                path = os.path.join(root, file)
                if os.path.relpath(path, target) not in wanted:
                    os.remove(path)


def locate(row):
    """Return the index of the row's old text nearest the recorded line, or None."""
    with open(os.path.join(REPO, row["file"]), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"]) - 1
    first = max(0, recorded - SEARCH_LINES)
    last = min(len(lines), recorded + SEARCH_LINES + 1)
    found = [index for index in range(first, last) if lines[index].strip() == row["old"]]
    if not found:
        return lines, None
    return lines, min(found, key=lambda index: abs(index - recorded))


def prepare(row):
    """Copy the tree with the mutant applied; return the target and the mutated line."""
    lines, index = locate(row)
    if index is None:
        return None, None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target = os.path.join(OUT, row["id"])
    os.makedirs(target, exist_ok=True)
    sync_tree(target, {row["file"]: "\n".join(lines).encode("utf-8")})
    return target, index + 1


def parse_test(test):
    """Return (kind, items, options, test filter) of a test command.

    kind is 'unit' with bench names as items or 'top' with module:ports
    items. The filter selects test functions by a regular expression, from
    COCOTB_TEST_FILTER=... on a unit bench or -k on the top-level runner.
    """
    words = shlex.split(test)
    if words[:3] == ["make", "-C", "dv/unit"]:
        options = []
        items = []
        test_filter = None
        for word in words[3:]:
            if word.startswith("COCOTB_TEST_FILTER="):
                test_filter = word.split("=", 1)[1]
            elif "=" in word:
                options.append(word)
            else:
                items.append(word)
        return "unit", items, options, test_filter
    if len(words) > 1 and words[0].startswith("python") and words[1] == "dv/env/run.py":
        options = []
        items = []
        test_filter = None
        rest = iter(words[2:])
        for word in rest:
            if word in ("-k", "--filter"):
                test_filter = next(rest)
            elif word.startswith("-"):
                options += [word, next(rest)]
            else:
                items.append(word if ":" in word else f"{word}:32")
        return "top", items, options, test_filter
    raise SystemExit(f"unknown test command {test}")


def runtime_dir(kind):
    """Return the folder of the shared Verilator run-time objects of a kind of build."""
    return os.path.join(OUT, "runtime", kind)


def unit_make(target, bench, options, jobs=BUILD_JOBS):
    return ["make", "-j", str(jobs), "-C", os.path.join(target, "dv", "unit"), f"REPO={target}",
            f"BUILD={os.path.join(target, 'build', 'unit')}"] + UNIT_BUILD + options + [bench]


def test_commands(kind, items, options, test_filter, target):
    """Return the commands that build and run a test on the tree in target."""
    if kind == "unit":
        commands = []
        for bench in items:
            build = os.path.join(target, "build", "unit", bench)
            verilate = unit_make(target, bench, options)
            verilate[-1:] = [f"BENCH={bench}", os.path.join(build, "Vtop.mk")]
            commands.append(verilate)
            commands.append(("runtime", kind, build))
            base = os.path.join(OUT, "base")
            if target != base:
                commands.append(("share", build, os.path.join(base, "build", "unit", bench), target,
                                 base))
            # Quote the pattern, as the cocotb makefile hands it to a shell
            extra = [f"COCOTB_TEST_FILTER='{test_filter}'"] if test_filter else []
            commands.append(unit_make(target, bench, options + extra))
        return commands
    root = os.path.join(target, "build", "top")
    command = [sys.executable, "dv/env/run.py", "--build-root", root, "--runtime",
               runtime_dir(kind)] + options
    if target != os.path.join(OUT, "base"):
        command += ["--share-from", os.path.join(OUT, "base", "build", "top")]
    if test_filter:
        command += ["--filter", test_filter]
    return [command + items]


def share_runtime(kind, build):
    """Copy the shared run-time objects into a build after its model was verilated.

    The copies are newer than the model's makefile, so make does not compile
    them again. A build without shared objects compiles its own.
    """
    source = runtime_dir(kind)
    if not os.path.isdir(source):
        return
    for name in os.listdir(source):
        if name.endswith(".o"):
            shutil.copyfile(os.path.join(source, name), os.path.join(build, name))


def share_model(build, base_build, target, base):
    """Copy the unmutated build's objects of the files that the mutant leaves the same.

    A one-line mutant changes few of the files that Verilator writes for a
    unit bench, so most objects of the unmutated build serve it too. Files
    are compared with the tree's folder named as in the unmutated copy, which
    only file names in assertion messages differ by. Nothing is shared unless
    every header is the same, as an object also depends on the class layouts
    in the headers. The copies are newer than the C++, so make keeps them.
    """
    if not os.path.isdir(base_build):
        return 0
    mine_prefix = os.path.join(target, "").encode()
    base_prefix = os.path.join(base, "").encode()

    def read(folder, name, prefix=None):
        with open(os.path.join(folder, name), "rb") as handle:
            text = handle.read()
        return text.replace(prefix, base_prefix) if prefix else text

    names = [name for name in os.listdir(build) if name.endswith((".cpp", ".h"))]
    for name in names:
        if name.endswith(".h") and (not os.path.exists(os.path.join(base_build, name)) or
                                    read(build, name, mine_prefix) != read(base_build, name)):
            return 0
    shared = [name for name in os.listdir(base_build) if "__pch.h." in name]
    for name in names:
        stem = name[:-len(".cpp")]
        if not name.endswith(".cpp") or not os.path.exists(os.path.join(base_build, stem + ".o")):
            continue
        if read(build, name, mine_prefix) == read(base_build, name):
            shared += [stem + ".o", stem + ".d"]

    # Copy the precompiled headers first, which every object depends on
    objects = 0
    for name in shared:
        if os.path.exists(os.path.join(base_build, name)):
            shutil.copyfile(os.path.join(base_build, name), os.path.join(build, name))
            objects += name.endswith(".o")
    return objects


def execute(commands, cwd, log, timeout):
    """Run commands in turn, each in its own process group.

    Return the exit code of the first that fails, 0, or None on time-out.
    """
    if commands and isinstance(commands[0], str):
        commands = [commands]
    deadline = None if timeout is None else time.time() + timeout
    with open(log, "w", encoding="utf-8") as handle:
        for command in commands:
            if command[0] == "runtime":
                share_runtime(command[1], command[2])
                continue
            if command[0] == "share":
                objects = share_model(*command[1:])
                handle.write(f"shared {objects} objects of {command[2]}\n")
                handle.flush()
                continue
            handle.write(f"$ {shlex.join(command)}\n")
            handle.flush()
            process = subprocess.Popen(
                command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True,
            )
            try:
                left = None if deadline is None else max(1, deadline - time.time())
                status = process.wait(timeout=left)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
            if status:
                return status
    return 0


def find_files(folder, names):
    for root, _, files in os.walk(folder):
        for file in files:
            if file in names:
                yield os.path.join(root, file)


def test_cases(folder):
    """Return {module.test: passed} of the results files under folder."""
    cases = {}
    for path in find_files(folder, ("results.xml",)):
        try:
            tree = ElementTree.parse(path)
        except ElementTree.ParseError:
            cases[os.path.relpath(path, folder)] = False
            continue
        for case in tree.iter("testcase"):
            name = f"{case.get('classname')}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            cases[name] = not bad and case.find("skipped") is None
    return cases


def test_failures(folder):
    """Return the number of failed test cases, or None if no test ran."""
    cases = test_cases(folder)
    if not cases:
        return None
    return sum(1 for passed in cases.values() if not passed)


def built(folder, since):
    return any(os.path.getmtime(path) >= since for path in find_files(folder, ("Vtop", "mcq_tb")))


def prove(row, target, jobs=1):
    """Run the row's eqy proof on the mutated copy; return (passed, log path)."""
    config = os.path.join(PROOFS, f"{row['id']}.eqy")
    work = os.path.join(target, "proof")
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # Give the config the unmutated copy as gold and the mutated copy as gate
    os.symlink(os.path.join(OUT, "base"), os.path.join(work, "gold"))
    os.symlink(target, os.path.join(work, "gate"))
    log = os.path.join(target, "proof.log")
    status = execute(["eqy", "-f", "-j", str(jobs), "-d", "eqy", config], work, log, PROOF_TIMEOUT)
    if status is None:
        with open(log, "a", encoding="utf-8") as handle:
            handle.write(f"proof stopped after {PROOF_TIMEOUT} s\n")
    with open(log, encoding="utf-8", errors="replace") as handle:
        passed = status == 0 and "DONE (PASS" in handle.read()
    return passed, os.path.relpath(log, REPO)


def run_one(row, timeout, waivers, proof_jobs=1, ready=None, keep=False):
    outcome = judge(row, timeout, waivers, proof_jobs, ready)
    # Free the mutant's models once judged, as 40 copies fill about 9 GB
    target = os.path.join(OUT, row["id"])
    if not keep and os.path.isdir(target):
        for folder in ("build", "proof"):
            shutil.rmtree(os.path.join(target, folder), ignore_errors=True)
    return outcome


def judge(row, timeout, waivers, proof_jobs, ready):
    start = time.time()
    target, line = prepare(row)
    if target is None:
        return {"result": "line gone", "seconds": 0.0, "note": "old text not found"}
    where = f"line {line}" if str(line) == row["line"] else f"line {line}, table says {row['line']}"
    say(f"{row['id']}: started, {row['file']} {where}")
    mutated = os.path.getmtime(os.path.join(target, row["file"]))

    # Try the proof of a mutant recorded as equivalent before its test
    config = os.path.join(PROOFS, f"{row['id']}.eqy")
    proof_note = ""
    if os.path.exists(config):
        passed, proof_log = prove(row, target, proof_jobs)
        if passed:
            note = f"proved by {os.path.relpath(config, REPO)}"
            return {"result": "equivalent", "seconds": time.time() - start, "note": note}
        proof_note = f", {os.path.relpath(config, REPO)} failed, {proof_log}"
        say(f"{row['id']}: proof failed, running its test")

    # Wait for the unmutated top-level models, whose blocks the build shares
    if ready is not None and parse_test(row["test"])[0] == "top":
        ready.wait()

    # Clear the results of an earlier run
    build = os.path.join(target, "build")
    for path in find_files(build, ("results.xml",)):
        os.remove(path)

    log = os.path.join(target, "run.log")
    status = execute(test_commands(*parse_test(row["test"]), target), target, log, timeout)
    seconds = time.time() - start
    note = os.path.relpath(log, REPO)
    if status is None:
        return {"result": "timeout", "seconds": seconds, "note": f"over {timeout} s, {note}"}
    if not built(build, mutated):
        return {"result": "no build", "seconds": seconds, "note": note}
    failures = test_failures(build)
    if failures is None:
        return {"result": "error", "seconds": seconds, "note": f"no test ran, {note}"}
    if failures or status:
        return {"result": "killed", "seconds": seconds, "note": f"{failures} failing tests"}
    if row["id"] in waivers and not proof_note:
        note = f"reason in {os.path.relpath(WAIVERS, REPO)}"
        return {"result": "waived", "seconds": seconds, "note": note}
    return {"result": "survived", "seconds": seconds, "note": proof_note[2:]}


def cost_rank(row):
    """Rank a row by the expected length of its test, longest first.

    The top-level rows come last, because they wait for the unmutated model.
    """
    kind, items, _, _ = parse_test(row["test"])
    if kind == "top":
        return 3
    return 1 if "osched" in items else 2


def baseline_jobs(rows):
    """Group the tests of the rows into runs on the unmutated tree, one per build.

    Each run covers the benches or modules that the rows name, with their
    test filters joined.
    """
    jobs = {}
    filters = {}
    for row in rows:
        kind, items, options, test_filter = parse_test(row["test"])
        if kind == "unit":
            for bench in items:
                jobs[("unit", bench)] = ("unit", [bench], options, None)
                filters.setdefault(("unit", bench), set()).add(test_filter)
            continue
        for item in items:
            ports = item.split(":")[1]
            entry = jobs.setdefault(("top", ports), ("top", [], options, None))
            if item not in entry[1]:
                entry[1].append(item)
            filters.setdefault(("top", ports), set()).add(test_filter)
    for key, found in filters.items():
        if None in found:
            continue
        kind, items, options, _ = jobs[key]
        joined = "|".join(sorted(found))
        jobs[key] = (kind, items, options, joined)
    return jobs


def result_folder(target, kind, item):
    if kind == "unit":
        return os.path.join(target, "build", "unit", item)
    module, ports = item.split(":")
    return os.path.join(target, "build", "top", f"p{ports}", "run", module)


def run_baseline(key, job, timeout, ready=None):
    """Run one group of tests on the unmutated tree; return their results by item."""
    if ready is not None and job[0] == "top":
        ready.wait()
    start = time.time()
    target = os.path.join(OUT, "base")
    say(f"base: started {' '.join(job[1])}")
    kind, items, options, test_filter = job
    for item in items:
        for path in find_files(result_folder(target, kind, item), ("results.xml",)):
            os.remove(path)
    log = os.path.join(target, f"{kind}-{key[1]}.log")
    status = execute(test_commands(kind, items, options, test_filter, target), target, log,
                     timeout)
    cases = {}
    if status is not None:
        for item in items:
            cases[item] = test_cases(result_folder(target, kind, item))
    return {"cases": cases, "seconds": time.time() - start, "log": os.path.relpath(log, REPO)}


def baseline_passes(row, baselines):
    """Tell whether every test the row selects ran and passed on the unmutated tree."""
    kind, items, _, test_filter = parse_test(row["test"])
    pattern = re.compile(test_filter) if test_filter else None
    for item in items:
        cases = {}
        for result in baselines.values():
            cases.update(result["cases"].get(item, {}))
        chosen = [passed for name, passed in cases.items() if not pattern or pattern.search(name)]
        if not chosen or not all(chosen):
            return False
    return True


def global_objects(build):
    """Return the run-time object files that the model's makefile lists."""
    classes = os.path.join(build, "Vtop_classes.mk")
    if not os.path.exists(classes):
        return []
    with open(classes, encoding="utf-8") as handle:
        text = handle.read().replace("\\\n", " ")
    objects = []
    for line in text.splitlines():
        if line.startswith("VM_GLOBAL") and "+=" in line:
            objects += [f"{name}.o" for name in line.split("+=")[1].split()]
    return objects


def keep_runtime(kind, build, objects, start):
    folder = runtime_dir(kind)
    os.makedirs(folder)
    for name in objects:
        shutil.copyfile(os.path.join(build, name), os.path.join(folder, name))
    say(f"runtime: {' '.join(objects)} kept for {kind} builds after {time.time() - start:.0f} s")


def prepare_unit(rows, timeout, jobs):
    """Compile the run-time objects once, then the unmutated model of every unit bench.

    Every unit build then copies the run-time objects instead of compiling
    its own, and the mutant builds share the model's objects that they leave
    the same. A failure here only costs time, as the builds then compile
    their own.
    """
    start = time.time()
    benches = [parse_test(row["test"]) for row in rows]
    benches = [(items[0], options) for kind, items, options, _ in benches if kind == "unit"]
    if not benches:
        return
    shutil.rmtree(runtime_dir("unit"), ignore_errors=True)
    bench, options = benches[0]
    target = os.path.join(OUT, "base")
    build = os.path.join(target, "build", "unit", bench)
    command = unit_make(target, bench, options)
    command[-1:] = [f"BENCH={bench}", os.path.join(build, "Vtop.mk")]
    log = os.path.join(OUT, "runtime-unit.log")
    status = execute(command, target, log, timeout)
    objects = global_objects(build) if status == 0 else []
    if objects:
        status = execute(["make", "-C", build, "-f", "Vtop.mk", "-j", str(len(objects))] + objects,
                         target, log, timeout)
    if status != 0 or not objects:
        say(f"runtime: unit builds compile their own run-time objects, see {os.path.relpath(log, REPO)}")
        return
    keep_runtime("unit", build, objects, start)

    # Build the unmutated models before any mutant of their bench
    start = time.time()
    commands = []
    for bench, options in dict((bench, options) for bench, options in benches).items():
        build = os.path.join(target, "build", "unit", bench)
        verilate = unit_make(target, bench, options, jobs)
        verilate[-1:] = [f"BENCH={bench}", os.path.join(build, "Vtop.mk")]
        model = unit_make(target, bench, options, jobs)
        model[-1:] = [f"BENCH={bench}", os.path.join(build, "Vtop")]
        commands += [verilate, ("runtime", "unit", build), model]
    log = os.path.join(OUT, "models-unit.log")
    status = execute(commands, target, log, timeout)
    state = "built" if status == 0 else f"not all built, see {os.path.relpath(log, REPO)}"
    say(f"models: unmutated unit benches {state} after {time.time() - start:.0f} s")


def prepare_top(rows, timeout, jobs, ready):
    """Build the unmutated top-level models that the mutant builds share blocks with."""
    try:
        start = time.time()
        sizes = set()
        for row in rows:
            kind, items, _, _ = parse_test(row["test"])
            if kind == "top":
                sizes.update(item.split(":")[1] for item in items)
        if not sizes:
            return
        shutil.rmtree(runtime_dir("top"), ignore_errors=True)
        target = os.path.join(OUT, "base")
        root = os.path.join(target, "build", "top")
        items = [f"test_smoke:{ports}" for ports in sorted(sizes, key=int)]
        say(f"runtime: building the unmutated {' and '.join(sorted(sizes, key=int))}-port models")
        log = os.path.join(OUT, "runtime-top.log")
        command = [sys.executable, "dv/env/run.py", "--build-root", root, "--build-only",
                   "--jobs", str(jobs)] + items
        status = execute(command, target, log, timeout)
        build = os.path.join(root, f"p{min(sizes, key=int)}")
        objects = global_objects(build) if status == 0 else []
        if not objects:
            say(f"runtime: top-level builds compile alone, see {os.path.relpath(log, REPO)}")
            return
        keep_runtime("top", build, objects, start)
    finally:
        ready.set()


def drop_rows(gone):
    rows = [row for row in read_table() if row["id"] not in gone]
    write_table(rows, read_notes())


def report(rows, outcomes, wall):
    summary = os.path.join(OUT, "results.tsv")
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("id\tfile\tline\tkind\tresult\tseconds\tnote\n")
        for row in rows:
            outcome = outcomes[row["id"]]
            handle.write(
                f"{row['id']}\t{row['file']}\t{row['line']}\t{row['kind']}\t{outcome['result']}\t"
                f"{outcome['seconds']:.0f}\t{outcome['note']}\n"
            )

    # Print the table
    place = max(len(f"{row['file']}:{row['line']}") for row in rows)
    kind = max(len(row["kind"]) for row in rows)
    print()
    print(f"{'id':4} {'line':{place}} {'kind':{kind}} {'result':10} {'time':>6}  note")
    for row in rows:
        outcome = outcomes[row["id"]]
        print(
            f"{row['id']:4} {row['file'] + ':' + row['line']:{place}} {row['kind']:{kind}} "
            f"{outcome['result']:10} {outcome['seconds']:5.0f}s  {outcome['note']}"
        )
    print()
    counts = {}
    for outcome in outcomes.values():
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
    names = ("waived", "timeout", "no build", "error", "line gone")
    others = [f"{counts[name]} {name}" for name in names if counts.get(name)]
    print(f"results in {os.path.relpath(summary, REPO)}, wall time {wall:.0f} s")
    if others:
        print(", ".join(others))
    if counts.get("no build"):
        print(f"rows that do not build leave {os.path.relpath(TABLE, REPO)}")
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('equivalent', 0)} equivalent")
    return 1 if any(counts.get(name) for name in FAILING) else 0


def run(args):
    start = time.time()
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("no rows to run")
    os.makedirs(OUT, exist_ok=True)
    waivers = read_waivers()
    jobs = max(1, min(args.jobs, MAX_JOBS))

    # Start the rows with proofs first, as their proofs take longest, then
    # the rest by the length of their tests. Each test also runs once on the
    # unmutated tree, so that a test that fails anyway cannot count as a kill.
    proved = [row for row in rows if os.path.exists(os.path.join(PROOFS, f"{row['id']}.eqy"))]
    others = sorted((row for row in rows if row not in proved), key=cost_rank)
    groups = baseline_jobs(rows)
    sync_tree(os.path.join(OUT, "base"), {})
    prepare_unit(rows, args.timeout, jobs)
    ready = threading.Event()
    builder = threading.Thread(target=prepare_top,
                               args=(rows, args.timeout, max(jobs, BUILD_JOBS), ready))
    builder.start()
    say(f"running {len(rows)} mutants and {len(groups)} unmutated test groups, {jobs} at a time")
    outcomes = {}
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row, args.timeout, waivers, args.proof_jobs, ready,
                               args.keep_builds): row
                   for row in proved}
        for key, job in groups.items():
            futures[pool.submit(run_baseline, key, job, args.timeout, ready)] = key
        for row in others:
            futures[pool.submit(run_one, row, args.timeout, waivers, 1, ready,
                                args.keep_builds)] = row
        for future in concurrent.futures.as_completed(futures):
            item = futures[future]
            if isinstance(item, tuple):
                result = future.result()
                baselines[item] = result
                failed = [test for test in groups[item][1]
                          if not result["cases"].get(test) or not all(result["cases"][test].values())]
                state = f"failing {' '.join(failed)}, {result['log']}" if failed else "passing"
                say(f"base: {' '.join(groups[item][1])} {state} in {result['seconds']:.0f} s")
                continue
            outcome = future.result()
            outcomes[item["id"]] = outcome
            note = f", {outcome['note']}" if outcome["note"] else ""
            say(f"[{len(outcomes):2}/{len(rows)}] {item['id']}: {outcome['result']} "
                f"in {outcome['seconds']:.0f} s{note}")
    builder.join()

    # Void the kills of tests that fail on the unmutated tree
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome["result"] == "killed" and not baseline_passes(row, baselines):
            outcome["result"] = "error"
            outcome["note"] = "its test also fails on the unmutated tree"
            say(f"{row['id']}: not a kill, its test also fails on the unmutated tree")

    # Drop rows whose line is gone
    gone = [row["id"] for row in rows if outcomes[row["id"]]["result"] == "line gone"]
    if gone:
        drop_rows(gone)
        table = os.path.relpath(TABLE, REPO)
        say(f"dropped {' '.join(gone)} from {table}, as the old text is no longer in its file")
    return report(rows, outcomes, time.time() - start)


def prove_all(args):
    rows = [row for row in read_table() if os.path.exists(os.path.join(PROOFS, f"{row['id']}.eqy"))]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    sync_tree(os.path.join(OUT, "base"), {})
    failed = 0
    for row in rows:
        start = time.time()
        target, _ = prepare(row)
        if target is None:
            say(f"{row['id']}: old text not found in {row['file']}")
            failed += 1
            continue
        config = os.path.relpath(os.path.join(PROOFS, f"{row['id']}.eqy"), REPO)
        say(f"{row['id']}: proving equivalence with {config}")
        passed, log = prove(row, target, max(1, min(args.jobs, MAX_JOBS)))
        verdict = "equivalent" if passed else "not proved"
        say(f"{row['id']}: {verdict} in {time.time() - start:.0f} s, log {log}")
        failed += 0 if passed else 1
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, default=10, help="rows per unit")
    draw_parser.add_argument("--total", type=int, help="rows drawn from all named units together")
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--test", help="test command for the drawn rows")
    draw_parser.add_argument("--since", metavar="COMMIT",
                             help="draw only on lines added or changed since COMMIT, --total rows "
                             "split among the units by their changed code lines")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    run_parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    run_parser.add_argument("--proof-jobs", type=int, default=1, help="eqy jobs of each proof")
    run_parser.add_argument("--keep-builds", action="store_true",
                            help="keep each mutant's models and proof folder for a later run")
    run_parser.add_argument("ids", nargs="*")
    prove_parser = commands.add_parser("prove", help="rerun the eqy proofs of equivalent rows")
    prove_parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    prove_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove_all(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
