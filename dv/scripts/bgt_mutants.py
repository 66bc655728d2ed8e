#!/usr/bin/env python3
# Bourget-DSP mutant draw and run

import argparse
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


def run_test(test, copy, build, timeout):
    if test.startswith("top:"):
        name = test.split(":", 1)[1]
        listing = os.path.join(build, "one_test.txt")
        with open(listing, "w") as handle:
            handle.write(f"{name} {seed_of(copy, name)}\n")
        command = f"make -C dv build channels BUILD_DIR={build}/dv JOBS=2 && python3 dv/scripts/bgt_run_tests.py " \
                  f"--binary {build}/dv/obj/Vbgt_tb_top --list {listing} --known /dev/null --jobs 1 " \
                  f"--log-dir {build}/logs --timeout {timeout} +CHANNEL_DIR={build}/dv/channels"
    else:
        command = f"make -C dv/unit/{test.split(':', 1)[1]} test BUILD_DIR={build}/unit"
    with open(os.path.join(build, "run.log"), "w") as log:
        try:
            status = subprocess.run(command, shell=True, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout * 4).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    text = open(os.path.join(build, "run.log")).read()
    if "build: failed" in text or "%Error" in text and "passed," not in text:
        return "no build"
    return "survived" if status == 0 else "killed"


def seed_of(copy, name):
    with open(os.path.join(copy, "dv", "tests", "bgt_test_list.txt")) as listing:
        for line in listing:
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] == name:
                return fields[1]
    return "1"


def run(args):
    rows = read_table(args.table)
    if args.ids:
        wanted = {int(item) for item in args.ids.split(",")}
        rows = [row for row in rows if int(row["id"]) in wanted]
    if args.unit_only:
        rows = [row for row in rows if row["test"].startswith("unit:")]
    print(f"mutants: running {len(rows)} rows of {args.table}", flush=True)
    results = {}
    for row in rows:
        build = os.path.join(REPO, "build", "mutants", row["id"])
        copy = os.path.join(build, "repo")
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(build)
        shutil.copytree(REPO, copy, ignore=shutil.ignore_patterns("build", ".git"))
        start = time.time()
        outcome = run_test(row["test"], copy, build, args.timeout) if apply_mutant(row, copy) else "line gone"
        results[row["id"]] = outcome
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} "
              f"({time.time() - start:.0f} s)", flush=True)
    killed = sum(outcome == "killed" for outcome in results.values())
    other = len(results) - killed
    print(f"mutants: {killed} killed, {other} not killed")
    print(f"{killed} passed, {other} failed")
    return 0 if other == 0 else 1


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
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
