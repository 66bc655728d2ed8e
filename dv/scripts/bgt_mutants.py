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


def run_logged(command, cwd, log_path, timeout, env=None):
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, shell=True, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env).returncode
        except subprocess.TimeoutExpired:
            return None


def run_unit(row, copy, build, timeout):
    log_path = os.path.join(build, "run.log")
    command = f"make -C dv/unit/{row['test'].split(':', 1)[1]} test BUILD_DIR={build}/unit"
    status = run_logged(command, copy, log_path, timeout * 4)
    if status is None:
        return "timeout"
    text = open(log_path).read()
    if "build: failed" in text or "build failed" in text or "%Error" in text and "passed," not in text:
        return "no build"
    return "survived" if status == 0 else "killed"


def prove_equivalent(row, copy, build, timeout):
    # Compare the unit with and without the fault, with the top-level file list on both sides
    module = row["test"].split(":", 1)[1]
    config = os.path.join(build, "equiv.eqy")
    with open(config, "w") as handle:
        for side, tree in (("gold", REPO), ("gate", copy)):
            handle.write(f"[{side}]\nread_slang -D SYNTHESIS --top {module} -F {tree}/rtl/top/bgt_top.f\n"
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
        status = run_logged(f"make -C dv channels BUILD_DIR={self.build} CHANNEL_JOBS=2", self.copy, log_path,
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

    def run_test(self, name, binary, folder):
        listing = os.path.join(folder, f"{name}.txt")
        with open(listing, "w") as handle:
            handle.write(f"{name} {seed_of(self.copy, name)}\n")
        log_path = os.path.join(folder, f"{name}.run.log")
        command = f"python3 dv/scripts/bgt_run_tests.py --binary {binary} --list {listing} --known /dev/null " \
                  f"--jobs 1 --log-dir {folder}/logs --timeout {self.timeout} " \
                  f"+CHANNEL_DIR={self.build}/channels"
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

    # Unit and eqy rows, each in its own copy
    for row in [row for row in rows if row["test"].split(":", 1)[0] in ("unit", "eqy")]:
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


def run_top_rows(args, root, rows, results, times):
    bench = TopBench(args, root)
    if "OBJCACHE=ccache" in bench.make_flags.split() and not shutil.which("ccache"):
        print("mutants: ccache is not on PATH, so no top-level row can run")
        for row in rows:
            results[row["id"]], times[row["id"]] = "no build", "0 s"
        return

    # Check that every catching test passes on the unmutated design
    bench.refresh()
    tests = sorted({row["test"].split(":", 1)[1] for row in rows})
    baseline = os.path.join(root, "baseline")
    shutil.rmtree(baseline, ignore_errors=True)
    os.makedirs(baseline)
    print("mutants: generating the channels", flush=True)
    channels_made = bench.make_channels()
    outcome, _ = build_top(bench, "baseline", os.path.join(baseline, "build.log"))
    good = set()
    if channels_made and outcome == "built":
        bench.keep_binary(os.path.join(baseline, "Vbgt_tb_top"))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.test_jobs) as pool:
            futures = {pool.submit(bench.run_test, name, os.path.join(baseline, "Vbgt_tb_top"), baseline): name
                       for name in tests}
            for future in concurrent.futures.as_completed(futures):
                test_outcome, seconds = future.result()
                print(f"baseline: {futures[future]} {test_outcome} in {seconds:.0f} s", flush=True)
                if test_outcome == "passed":
                    good.add(futures[future])
    else:
        print(f"baseline: channels {'made' if channels_made else 'failed'}, build {outcome}", flush=True)

    # Build and test each row in turn
    for row in rows:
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
            binary = os.path.join(folder, "Vbgt_tb_top")
            bench.keep_binary(binary)
            test_outcome, seconds = bench.run_test(name, binary, folder)
            os.remove(binary)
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
