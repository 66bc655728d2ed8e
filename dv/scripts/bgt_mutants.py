#!/usr/bin/env python3
# Bourget-DSP mutant draw and run

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE_HEADER = ["id", "class", "file", "line", "old", "new", "test"]

# Fault operators, tried in this order from a rotating start: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r">>>", ">>"),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|enable|state|count|busy|hold|load|reinit|mode|select|"
    r"phase|status|timer|step|window|clear|ready|write|read|match|last|expire|flag|event|pulse|run")
SKIP_LINE = re.compile(r"^\s*(//|input|output|module|endmodule|import|localparam|parameter|typedef|"
                       r"logic|wire|genvar|`|\)|\(|\.|end\b|begin\b|for\b|\$error)|.*(: g_|rst_n|rst_sync_n)")


def candidate_lines():
    lines = []
    for folder, _, files in sorted(os.walk(os.path.join(REPO, "rtl"))):
        for name in sorted(files):
            if not name.endswith(".sv") or name.endswith("_checker.sv") or name == "bgt_pkg.sv":
                continue
            path = os.path.join(folder, name)
            relative = os.path.relpath(path, REPO)
            with open(path) as source:
                for number, text in enumerate(source, start=1):
                    code = text.split("//", 1)[0].rstrip()
                    if not code.strip() or SKIP_LINE.match(code):
                        continue
                    if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                        kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                        lines.append((kind, relative, number, code))
    return lines


def shuffled(items, seed):
    # Draw with shuf from a fixed byte stream so that the draw can be repeated
    source = os.path.join(REPO, "build", "mutants", f"random_{seed}.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as stream:
        stream.write(subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:bgt{seed}", "-nosalt",
                                     "-pbkdf2"], input=bytes(1 << 20), capture_output=True,
                                    check=True).stdout)
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                            text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def mutate(code, start):
    for offset in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            old = code.strip()
            new = (code[:match.start()] + replacement + code[match.end():]).strip()
            return old, new
    return None


def read_table(path):
    rows = []
    with open(path) as source:
        for line in source:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(TABLE_HEADER, fields)))
    return rows


def draw(args):
    existing = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], row["line"]) for row in existing}
    lines = [line for line in candidate_lines() if (line[1], str(line[2])) not in taken]
    picked = []
    for kind in ("control", "datapath"):
        pool = shuffled([line for line in lines if line[0] == kind], args.seed)
        picked += pool[:args.count // 2 if kind == "control" else args.count - args.count // 2]
    next_id = max([int(row["id"]) for row in existing], default=0) + 1
    with open(args.table, "a") as table:
        if not existing:
            table.write("\t".join(TABLE_HEADER) + "\n")
        for index, (kind, relative, number, code) in enumerate(picked):
            old, new = mutate(code, next_id + index)
            table.write("\t".join([str(next_id + index), kind, relative, str(number), old, new, "top:smoke"])
                        + "\n")
            print(f"drew {next_id + index}: {relative}:{number} ({kind})")
    print(f"draw: {len(picked)} rows added to {args.table}; set the catching test of each before any run")


def find_line(text, old, recorded):
    # Prefer the recorded line, else the nearest line that holds the old text
    index = recorded - 1
    if 0 <= index < len(text) and old in text[index]:
        return index
    hits = [number for number, line in enumerate(text) if old in line]
    if not hits:
        return None
    return min(hits, key=lambda number: (abs(number - index), number))


def apply_mutant(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as source:
        text = source.read().split("\n")
    index = find_line(text, row["old"], int(row["line"]))
    if index is None:
        print(f"mutant {row['id']}: old text not found in {row['file']}, line gone", flush=True)
        return False
    moved = "" if index + 1 == int(row["line"]) else f" (recorded at line {row['line']})"
    print(f"mutant {row['id']}: applied at {row['file']}:{index + 1}{moved}", flush=True)
    text[index] = text[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as target:
        target.write("\n".join(text))
    return True


SCHEMA_PACKAGE = "bgt_mutant_pkg"
SCHEMA_PLUSARG = "BGT_MUTANT"
STATEMENT_STOP = re.compile(r"\b(begin|end|endcase|else)\b")
DECLARATION = re.compile(r"^\s*(localparam|parameter|logic|wire|reg|int|integer|bit|genvar|typedef|for)\b")


def masked(text):
    # Blank out comments and strings, keeping every offset
    out = list(text)
    for match in re.finditer(r"//[^\n]*|/\*.*?\*/|\"(?:\\.|[^\"\\])*\"", text, re.S):
        for index in range(match.start(), match.end()):
            if out[index] != "\n":
                out[index] = " "
    return "".join(out)


def enclosing_group(code, start, end):
    # Innermost parenthesised expression around [start, end) inside one statement
    depth = 0
    index = start - 1
    while index >= 0:
        char = code[index]
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                if char != "(":
                    index -= 1
                    continue
                break
            depth -= 1
        elif char == ";" or STATEMENT_STOP.match(code, index) and not re.match(r"\w", code[index - 1]):
            if depth == 0:
                return None
        index -= 1
    if index < 0:
        return None
    opening = index
    depth = 0
    for close in range(opening, len(code)):
        if code[close] in "([{":
            depth += 1
        elif code[close] in ")]}":
            depth -= 1
            if depth == 0:
                break
    else:
        return None
    if close < end:
        return None
    inner = code[opening + 1:close]
    level = 0
    for char in inner:
        level += char in "([{"
        level -= char in ")]}"
        if level == 0 and char in ",;":
            return None
    before = code[:opening].rstrip()
    if before.endswith("#") or re.search(r"\.\w+$", before) or re.search(r"\bfor$", before):
        return None
    return opening + 1, close


def statement_value(code, start, end):
    # Right-hand side of the assignment statement around [start, end)
    stop = code.find(";", end)
    if stop < 0:
        return None
    first = max(code.rfind(";", 0, start), -1) + 1
    for match in STATEMENT_STOP.finditer(code, first, start):
        first = max(first, match.end())
    statement = code[first:stop]
    if DECLARATION.match(statement):
        return None
    returned = re.match(r"\s*return\b", statement)
    if returned:
        value = first + returned.end()
        return (value, stop) if value <= start <= end <= stop else None
    depth = 0
    for offset, char in enumerate(statement):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth or char not in "<=":
            continue
        if char == "<":
            if statement[offset + 1:offset + 2] == "=":
                value = first + offset + 2
                break
            continue
        if statement[offset + 1:offset + 2] == "=" or statement[offset - 1:offset] in ("=", "!", "<", ">"):
            continue
        value = first + offset + 1
        break
    else:
        return None
    if not value <= start <= end <= stop:
        return None
    return value, stop


def schema_edit(text, row):
    # Locate the change of one row and the expression that holds it
    lines = text.split("\n")
    index = find_line(lines, row["old"], int(row["line"]))
    if index is None:
        return None
    old, new = row["old"], row["new"]
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    base = sum(len(line) + 1 for line in lines[:index]) + lines[index].index(old)
    start, end = base + prefix, base + len(old) - suffix
    code = masked(text)
    region = enclosing_group(code, start, end) or statement_value(code, start, end)
    if region is None:
        return None
    first, last = region
    before = text[first:last]
    after = text[first:start] + new[prefix:len(new) - suffix] + text[end:last]
    wrapped = f"(({SCHEMA_PACKAGE}::active == 32'd{row['id']}) ? ({after.strip()}) : ({before.strip()}))"
    lead = before[:len(before) - len(before.lstrip())]
    trail = before[len(before.rstrip()):]
    return first, last, lead + wrapped + trail, index + 1


def build_schema(copy, rows):
    # Put every row into one copy behind a run-time select, or return it as not expressible
    edits = {}
    left_out = []
    for row in rows:
        path = os.path.join(copy, row["file"])
        with open(path) as source:
            text = source.read()
        edit = schema_edit(text, row)
        if edit is None:
            left_out.append(row)
            continue
        edits.setdefault(row["file"], []).append((edit, row))
    for relative, items in edits.items():
        path = os.path.join(copy, relative)
        with open(path) as source:
            text = source.read()
        items.sort(key=lambda item: item[0][0], reverse=True)
        limit = len(text) + 1
        for (first, last, replacement, number), row in items:
            if last > limit:
                left_out.append(row)
                print(f"mutant {row['id']}: overlaps another row in {relative}, built on its own", flush=True)
                continue
            text = text[:first] + replacement + text[last:]
            limit = first
            print(f"mutant {row['id']}: selectable at {relative}:{number}", flush=True)
        with open(path, "w") as target:
            target.write(text)

    # Read the select from a plusarg, in a package placed ahead of the design's own package
    package_path = os.path.join(copy, "rtl", "common", "bgt_pkg.sv")
    with open(package_path) as source:
        package_text = source.read()
    with open(package_path, "w") as target:
        target.write(f"package {SCHEMA_PACKAGE};\n"
                     f"  function automatic int unsigned read_active();\n"
                     f"    int unsigned value = 0;\n"
                     f"    void'($value$plusargs(\"{SCHEMA_PLUSARG}=%d\", value));\n"
                     f"    return value;\n"
                     f"  endfunction\n"
                     f"  int unsigned active = read_active();\n"
                     f"endpackage\n\n" + package_text)
    return left_out


def run_logged(command, cwd, log_path, timeout, env=None):
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, shell=True, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env).returncode
        except subprocess.TimeoutExpired:
            return None


def run_unit(row, copy, build, timeout, select=0):
    log_path = os.path.join(build, f"run_{select}.log" if select else "run.log")
    command = f"make -C dv/unit/{row['test'].split(':', 1)[1]} test BUILD_DIR={build}/unit"
    if select:
        command += f" RUN_PLUSARGS=+{SCHEMA_PLUSARG}={select}"
    status = run_logged(command, copy, log_path, timeout * 4)
    if status is None:
        return "timeout"
    text = open(log_path).read()
    if "build: failed" in text or "build failed" in text or "%Error" in text and "passed," not in text:
        return "no build"
    return "survived" if status == 0 else "killed"


def run_unit_shared(args, root, rows, results, times):
    # Build each unit testbench once with its rows selectable, and run it once per row
    alone = []
    for unit in sorted({row["test"].split(":", 1)[1] for row in rows}):
        group = [row for row in rows if row["test"] == f"unit:{unit}"]
        build = os.path.join(root, f"unit_{unit}")
        copy = os.path.join(build, "repo")
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(build)
        shutil.copytree(REPO, copy, ignore=shutil.ignore_patterns("build", ".git"))
        left_out = build_schema(copy, group)
        alone += left_out
        group = [row for row in group if row not in left_out]
        if not group:
            continue
        start = time.time()
        baseline = run_unit(group[0], copy, build, args.timeout)
        seconds = time.time() - start
        print(f"unit {unit}: shared build of {len(group)} rows and unmutated run: {baseline} in {seconds:.0f} s",
              flush=True)
        if baseline != "survived":
            # The testbench must pass with no row selected
            print(f"unit {unit}: the unmutated run did not pass, so its rows are run on their own", flush=True)
            alone += group
            continue
        for row in group:
            start = time.time()
            outcome = run_unit(row, copy, build, args.timeout, select=int(row["id"]))
            results[row["id"]] = outcome
            times[row["id"]] = f"{seconds / len(group):.0f} s build share, {time.time() - start:.0f} s test"
            print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} "
                  f"({times[row['id']]})", flush=True)
    return alone


def prove_equivalent(row, copy, build, timeout):
    # Compare the unit with and without the fault, with the top-level file list on both sides
    module = row["test"].split(":", 1)[1]
    config = os.path.join(build, "equiv.eqy")
    with open(config, "w") as handle:
        for side, tree in (("gold", REPO), ("gate", copy)):
            # A wrapper in dv/mutants can set a module's parameters as its parent does
            wrapper = os.path.join(tree, "dv", "mutants", f"{module}.sv")
            extra = f" {wrapper}" if os.path.exists(wrapper) else ""
            handle.write(f"[{side}]\nread_slang -D SYNTHESIS --top {module} -F {tree}/rtl/top/bgt_top.f{extra}\n"
                         f"prep -top {module}\n\n")
        handle.write("[strategy sat]\nuse sat\ndepth 10\n")
    log_path = os.path.join(build, "run.log")
    status = run_logged(f"eqy -f -j 2 -d {build}/eqy {config}", build, log_path, timeout * 4)
    if status is None:
        return "timeout"
    text = open(log_path).read()
    if "read_gold: finished (returncode=0)" not in text or "read_gate: finished (returncode=0)" not in text:
        return "no build"
    return "equivalent" if status == 0 and "DONE (PASS, rc=0)" in text else "not proven"


def seed_of(copy, name):
    with open(os.path.join(copy, "dv", "tests", "bgt_test_list.txt")) as listing:
        for line in listing:
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] == name:
                return fields[1]
    return "1"


class TopBench:
    """One fixed copy and object folder for every top-level build, so that ccache hits across rows"""

    def __init__(self, args, root):
        self.root = root
        self.work = os.path.join(root, "work")
        self.copy = os.path.join(self.work, "repo")
        self.build = os.path.join(self.work, "dv")
        self.timeout = args.timeout
        self.build_timeout = args.build_timeout
        self.make_flags = args.model_makeflags
        self.verilator_flags = args.verilator_flags
        self.build_jobs = args.build_jobs
        self.channel_build = os.path.abspath(args.channel_build) if args.channel_build else self.build
        self.env = dict(os.environ)
        if "OBJCACHE=ccache" in self.make_flags.split():
            self.env.setdefault("CCACHE_DIR", os.path.join(root, "ccache"))
            self.env.setdefault("CCACHE_SLOPPINESS",
                                "pch_defines,time_macros,include_file_mtime,include_file_ctime")
            self.env.setdefault("CCACHE_MAXSIZE", "20G")

    def refresh(self):
        shutil.rmtree(self.copy, ignore_errors=True)
        shutil.copytree(REPO, self.copy, ignore=shutil.ignore_patterns("build", ".git"))

    def make_channels(self):
        log_path = os.path.join(self.work, "channels.log")
        # The channels come from the scripts only, so an up-to-date folder of the tests is taken as it is
        status = run_logged(f"make -C dv channels BUILD_DIR={self.channel_build} CHANNEL_JOBS=2", REPO, log_path,
                            self.build_timeout, self.env)
        return status == 0

    def compile(self, log_path):
        # Build from an empty object folder, so every object comes from the compiler or the cache
        shutil.rmtree(os.path.join(self.build, "obj"), ignore_errors=True)
        command = f"make -C dv build BUILD_DIR={self.build} BUILD_JOBS={self.build_jobs} " \
                  f"EXTRA_VERILATOR_FLAGS='{self.verilator_flags}' MODEL_MAKEFLAGS='{self.make_flags}'"
        start = time.time()
        status = run_logged(command, self.copy, log_path, self.build_timeout, self.env)
        seconds = time.time() - start
        if status is None:
            return "timeout", seconds
        binary = os.path.join(self.build, "obj", "Vbgt_tb_top")
        if status != 0 or not os.access(binary, os.X_OK):
            return "no build", seconds
        return "built", seconds

    def keep_binary(self, target):
        shutil.copy2(os.path.join(self.build, "obj", "Vbgt_tb_top"), target)

    def run_test(self, name, binary, folder, plusargs=""):
        listing = os.path.join(folder, f"{name}.txt")
        with open(listing, "w") as handle:
            handle.write(f"{name} {seed_of(self.copy, name)}\n")
        log_path = os.path.join(folder, f"{name}.run.log")
        command = f"python3 dv/scripts/bgt_run_tests.py --binary {binary} --list {listing} --known /dev/null " \
                  f"--jobs 1 --log-dir {folder}/logs --timeout {self.timeout} " \
                  f"+CHANNEL_DIR={self.channel_build}/channels {plusargs}"
        start = time.time()
        status = run_logged(command, REPO, log_path, self.timeout * 2)
        seconds = time.time() - start
        text = open(log_path).read()
        if status is None or "killed after" in text:
            return "timeout", seconds
        if "no simulator binary" in text or not re.search(r"^\d+ passed, \d+ failed", text, re.M):
            return "no run", seconds
        return ("passed" if status == 0 else "failed"), seconds


def cache_stats(env):
    result = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True, env=env)
    stats = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    return int(stats.get("direct_cache_hit", 0)) + int(stats.get("preprocessed_cache_hit", 0)), \
        int(stats.get("cache_miss", 0))


def build_top(bench, label, log_path):
    uses_cache = "OBJCACHE=ccache" in bench.make_flags.split()
    if uses_cache:
        subprocess.run(["ccache", "--zero-stats"], capture_output=True, env=bench.env)
    outcome, seconds = bench.compile(log_path)
    note = ""
    if uses_cache:
        hits, misses = cache_stats(bench.env)
        note = f", ccache {hits} hits, {misses} misses"
    print(f"{label}: build {outcome} in {seconds:.0f} s{note}", flush=True)
    return outcome, seconds


def run(args):
    rows = read_table(args.table)
    if args.ids:
        # Keep the order of the list, so that cheap rows can go first
        by_id = {int(row["id"]): row for row in rows}
        rows = [by_id[int(item)] for item in args.ids.split(",") if int(item) in by_id]
    if args.unit_only:
        rows = [row for row in rows if row["test"].startswith("unit:")]
    if args.top_only:
        rows = [row for row in rows if row["test"].startswith("top:")]
    root = os.path.abspath(args.build_dir)
    os.makedirs(root, exist_ok=True)
    print(f"mutants: running {len(rows)} rows of {args.table} in {root}", flush=True)
    results = {}
    times = {}

    # Waived rows carry their reason in the test column
    for row in [row for row in rows if row["test"].startswith("waived:")]:
        results[row["id"]], times[row["id"]] = "waived", "0 s"
        print(f"mutant {row['id']} {row['file']}:{row['line']}: waived, {row['test'].split(':', 1)[1]}",
              flush=True)

    # Unit rows share a build per testbench, and eqy rows and the rest take a copy each
    own_copy = [row for row in rows if row["test"].startswith("eqy:")]
    unit_rows = [row for row in rows if row["test"].startswith("unit:")]
    if args.shared and unit_rows:
        own_copy += run_unit_shared(args, root, unit_rows, results, times)
    else:
        own_copy += unit_rows
    for row in own_copy:
        build = os.path.join(root, row["id"])
        copy = os.path.join(build, "repo")
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(build)
        shutil.copytree(REPO, copy, ignore=shutil.ignore_patterns("build", ".git"))
        start = time.time()
        check = prove_equivalent if row["test"].startswith("eqy:") else run_unit
        outcome = check(row, copy, build, args.timeout) if apply_mutant(row, copy) else "line gone"
        results[row["id"]] = outcome
        times[row["id"]] = f"{time.time() - start:.0f} s"
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} ({times[row['id']]})",
              flush=True)

    top_rows = [row for row in rows if row["test"].startswith("top:")]
    if top_rows:
        run_top_rows(args, root, top_rows, results, times)

    # Record the outcome of every row
    with open(os.path.join(root, "results.tsv"), "w") as table:
        table.write("id\ttest\toutcome\ttime\n")
        for row in rows:
            table.write(f"{row['id']}\t{row['test']}\t{results[row['id']]}\t{times[row['id']]}\n")
    killed = sum(outcome in ("killed", "equivalent") for outcome in results.values())
    waived = sum(outcome == "waived" for outcome in results.values())
    other = len(results) - killed - waived
    print(f"mutants: {killed} killed or proven equivalent, {waived} waived, {other} not")
    print(f"{killed} passed, {other} failed")
    return 0 if other == 0 else 1


def run_baseline(args, bench, rows, binary, folder):
    # Check that every catching test passes on the unmutated design
    tests = sorted({row["test"].split(":", 1)[1] for row in rows})
    good = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.test_jobs) as pool:
        futures = {pool.submit(bench.run_test, name, binary, folder): name for name in tests}
        for future in concurrent.futures.as_completed(futures):
            test_outcome, seconds = future.result()
            print(f"baseline: {futures[future]} {test_outcome} in {seconds:.0f} s", flush=True)
            if test_outcome == "passed":
                good.add(futures[future])
    return good


def run_shared_rows(args, bench, root, rows, results, times, build_seconds, binary, good):
    # Run each row's test on the shared binary with the row selected
    def one(row):
        name = row["test"].split(":", 1)[1]
        folder = os.path.join(root, row["id"])
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        if name not in good:
            return row, "test fails unmutated", 0.0
        test_outcome, seconds = bench.run_test(name, binary, folder, f"+{SCHEMA_PLUSARG}={row['id']}")
        return row, {"passed": "survived", "failed": "killed"}.get(test_outcome, test_outcome), seconds

    share = build_seconds / max(len(rows), 1)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.test_jobs) as pool:
        for row, outcome, seconds in pool.map(one, rows):
            results[row["id"]] = outcome
            times[row["id"]] = f"{share:.0f} s build share, {seconds:.0f} s test"
            print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} "
                  f"({times[row['id']]})", flush=True)


def run_top_rows(args, root, rows, results, times):
    bench = TopBench(args, root)
    if "OBJCACHE=ccache" in bench.make_flags.split() and not shutil.which("ccache"):
        print("mutants: ccache is not on PATH, so no top-level row can run")
        for row in rows:
            results[row["id"]], times[row["id"]] = "no build", "0 s"
        return

    # Put the rows that can be selected at run time into one shared copy
    bench.refresh()
    # Every top-level row of the table goes into the copy, so that one binary serves any selection
    alone = rows
    if args.shared:
        every = [row for row in read_table(args.table) if row["test"].startswith("top:")]
        left_out = build_schema(bench.copy, every)
        alone = [row for row in rows if row["id"] in {other["id"] for other in left_out}]
    shared = [row for row in rows if row not in alone]
    baseline = os.path.join(root, "baseline")
    shutil.rmtree(baseline, ignore_errors=True)
    os.makedirs(baseline)
    print("mutants: generating the channels", flush=True)
    channels_made = bench.make_channels()
    label = f"shared build of {len(shared)} rows" if shared else "baseline"
    outcome, build_seconds = build_top(bench, label, os.path.join(baseline, "build.log"))
    good = set()
    binary = os.path.join(baseline, "Vbgt_tb_top")
    if channels_made and outcome == "built":
        # With no row selected the shared copy is the unmutated design
        bench.keep_binary(binary)
        good = run_baseline(args, bench, rows, binary, baseline)
    else:
        print(f"baseline: channels {'made' if channels_made else 'failed'}, build {outcome}", flush=True)
        if shared:
            print("mutants: the shared build failed, so every row is built on its own", flush=True)
            alone, shared = rows, []
    if shared:
        run_shared_rows(args, bench, root, shared, results, times, build_seconds, binary, good)

    # Build and test each remaining row in turn
    for row in alone:
        name = row["test"].split(":", 1)[1]
        folder = os.path.join(root, row["id"])
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        if name not in good:
            results[row["id"]], times[row["id"]] = "test fails unmutated", "0 s"
            print(f"mutant {row['id']}: {name} does not pass on the unmutated design, not run", flush=True)
            continue
        bench.refresh()
        if not apply_mutant(row, bench.copy):
            results[row["id"]], times[row["id"]] = "line gone", "0 s"
            continue
        outcome, build_seconds = build_top(bench, f"mutant {row['id']}", os.path.join(folder, "build.log"))
        if outcome == "built":
            row_binary = os.path.join(folder, "Vbgt_tb_top")
            bench.keep_binary(row_binary)
            test_outcome, seconds = bench.run_test(name, row_binary, folder)
            os.remove(row_binary)
            outcome = {"passed": "survived", "failed": "killed"}.get(test_outcome, test_outcome)
            times[row["id"]] = f"{build_seconds:.0f} s build, {seconds:.0f} s test"
        else:
            times[row["id"]] = f"{build_seconds:.0f} s build"
        results[row["id"]] = outcome
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} ({times[row['id']]})",
              flush=True)


def main():
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--unit-only", action="store_true")
    run_parser.add_argument("--top-only", action="store_true")
    run_parser.add_argument("--channel-build", default="", help="build folder whose channels the tests use")
    run_parser.add_argument("--shared", action="store_true",
                            help="build the top-level rows once, each selected at run time")
    run_parser.add_argument("--build-dir", default=os.path.join(REPO, "build", "mutants"))
    run_parser.add_argument("--build-timeout", type=int, default=5400)
    run_parser.add_argument("--build-jobs", type=int, default=2)
    run_parser.add_argument("--test-jobs", type=int, default=2)
    run_parser.add_argument("--model-makeflags", default="OBJCACHE=ccache")
    run_parser.add_argument("--verilator-flags", default="--output-groups 0")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
