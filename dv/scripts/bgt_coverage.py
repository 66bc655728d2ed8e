#!/usr/bin/env python3
# Bourget-DSP coverage report

import argparse
import fnmatch
import os
import re
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DV_DIR = os.path.join(REPO, "dv")

# Line points that stand for one arm of a decision
ARM_COMMENTS = {"if", "elsif", "else", "case"}

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


class Report:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        print(f"{'PASS' if ok else 'FAIL':5s} {text}", flush=True)
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def repo_path(name):
    # The top-level build names files relative to dv/, the unit builds name them in full
    path = name if os.path.isabs(name) else os.path.join(DV_DIR, name)
    return os.path.relpath(os.path.normpath(path), REPO)


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if item:
            name, _, value = item.partition("\x02")
            fields[name] = value
    return fields


def line_set(text, fallback):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {fallback}


def read_exclusions(path):
    rules = []
    with open(path) as source:
        for number, text in enumerate(source, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not fields[3]:
                raise ValueError(f"{path}:{number}: want pattern | lines | text | reason")
            pattern, lines, snippet, reason = fields
            if lines == "all":
                span = None
            else:
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            rules.append({"where": f"{path}:{number}", "pattern": pattern, "span": span, "text": snippet,
                          "reason": reason, "used": 0})
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule["pattern"]):
            if rule["span"] is None or rule["span"][0] <= line <= rule["span"][1]:
                rule["used"] += 1
                return True
    return False


def run(command, report, what):
    result = subprocess.run(command, cwd=DV_DIR, capture_output=True, text=True)
    report.check(result.returncode == 0, f"{what} (exit status {result.returncode})")
    if result.returncode != 0:
        print(result.stdout + result.stderr, flush=True)
    return result.returncode == 0


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:>6d}/{total:<6d}{percent(hit, total):6.1f}%"


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data of the last make test and report it")
    parser.add_argument("--tests-dir", required=True, help="coverage folder of the top-level tests")
    parser.add_argument("--unit-data", action="append", default=[], help="coverage file of a unit testbench")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-dir", required=True, help="folder of the cover modules")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    report = Report()
    os.makedirs(args.out, exist_ok=True)

    # Find the data file of every test of the last run
    files = []
    names_path = os.path.join(args.tests_dir, "tests.txt")
    if os.path.exists(names_path):
        with open(names_path) as source:
            names = [line.strip() for line in source if line.strip()]
        missing = [name for name in names if not os.path.exists(os.path.join(args.tests_dir, name + ".dat"))]
        report.check(not missing and names,
                     f"top-level data: {len(names) - len(missing)} of {len(names)} tests wrote coverage"
                     + (f", missing {' '.join(missing)}" if missing else ""))
        files += [os.path.join(args.tests_dir, name + ".dat") for name in names if name not in missing]
    else:
        report.check(False, f"top-level data: no test list {names_path}")
    for path in args.unit_data:
        present = os.path.exists(path)
        report.check(present, f"unit data: {path}" + ("" if present else " missing"))
        if present:
            files.append(path)
    print(f"coverage: merging {len(files)} data files", flush=True)

    # Merge the data, then annotate the sources and write the lcov file from the merged data
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not files or not run(["verilator_coverage", "--write", merged] + files, report,
                            f"verilator_coverage merged {len(files)} files into {merged}"):
        print(f"coverage: {report.passed} passed, {report.failed} failed")
        return 1
    run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"), "--annotate-min", "1", merged],
        report, f"verilator_coverage annotated the sources in {os.path.join(args.out, 'annotated')}")
    run(["verilator_coverage", "--write-info", os.path.join(args.out, "merged.info"), merged], report,
        f"verilator_coverage wrote {os.path.join(args.out, 'merged.info')}")

    # Read the merged points, every line of the file
    try:
        rules = read_exclusions(args.exclusions)
    except ValueError as error:
        report.check(False, str(error))
        print(f"coverage: {report.passed} passed, {report.failed} failed")
        return 1
    lines = {}
    branches = {}
    cover_hits = {}
    unparsed = 0
    with open(merged, encoding="utf-8", errors="replace") as source:
        for text in source:
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = POINT_LINE.match(text)
            if not match:
                unparsed += 1
                continue
            fields = parse_key(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t", "")
            path = repo_path(fields.get("f", ""))
            line = int(fields.get("l", "0"))

            # Sum each cover point over its instances and builds
            if path.startswith(os.path.relpath(args.cover_dir, REPO) + os.sep):
                if kind == "user":
                    name = f"{os.path.basename(path)[:-3]} {fields.get('o', '')}"
                elif kind == "covergroup":
                    name = f"{os.path.basename(path)[:-3]} {fields.get('h', '')}"
                else:
                    continue
                cover_hits[name] = cover_hits.get(name, 0) + count
                continue

            # Keep the line and branch points of the design, by source position over every instance
            if not path.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
                continue
            if excluded(rules, path, line):
                continue
            for covered in line_set(fields.get("S", ""), line):
                if not excluded(rules, path, covered):
                    key = (path, covered)
                    lines[key] = lines.get(key, False) or count > 0
            if kind == "branch" or fields.get("o", "") in ARM_COMMENTS:
                key = (path, line, fields.get("n", ""), fields.get("o", ""))
                branches[key] = branches.get(key, False) or count > 0
    report.check(unparsed == 0, f"merged data read, {unparsed} unparsed lines")

    # Check that every exclusion still names the line it was written for
    sources = {}
    for rule in rules:
        if rule["span"] is not None:
            path = os.path.join(REPO, rule["pattern"])
            if path not in sources:
                sources[path] = open(path).read().splitlines() if os.path.exists(path) else []
            text = sources[path][rule["span"][0] - 1] if len(sources[path]) >= rule["span"][0] else ""
            report.check(rule["text"] in text,
                         f"exclusion {rule['where']} ({rule['pattern']} {rule['span'][0]}) still reads "
                         f"'{rule['text']}'")
        if not rule["used"]:
            report.check(False, f"exclusion {rule['where']} ({rule['pattern']}) matches no point")

    # Print the figures of each file and unit
    files_seen = sorted({key[0] for key in lines} | {key[0] for key in branches})
    print(f"{'File':44s} {'Lines':>20s} {'Branches':>20s}")
    units = {}
    for path in files_seen:
        line_hit = sum(1 for key, hit in lines.items() if key[0] == path and hit)
        line_total = sum(1 for key in lines if key[0] == path)
        branch_hit = sum(1 for key, hit in branches.items() if key[0] == path and hit)
        branch_total = sum(1 for key in branches if key[0] == path)
        unit = path.split(os.sep)[1]
        totals = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value
        below = " below target" if percent(line_hit, line_total) < args.target or \
            percent(branch_hit, branch_total) < args.target else ""
        print(f"{path:44s} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}{below}")
    print(f"{'Unit':44s} {'Lines':>20s} {'Branches':>20s}")
    for unit, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
        print(f"{'rtl/' + unit:44s} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}")

    # List the branches never taken, for a look at the annotated sources
    # Verilator 5.052 never counts an arm that ends in a return, so such an arm is marked here and
    # still counts as missed.
    returns = 0
    for path, line, column, comment in sorted(key for key, hit in branches.items() if not hit):
        with open(os.path.join(REPO, path)) as source:
            text = source.read().splitlines()
        arm = " ".join(text[line - 1:line + 1])
        note = ""
        if re.search(r"\breturn\b", arm):
            note = ", arm returns"
            returns += 1
        print(f"missed branch {path}:{line}.{column} {comment}{note}")
    if returns:
        print(f"coverage: {returns} missed branches end in a return, which Verilator 5.052 never counts")

    # Check the totals against the target
    line_hit = sum(1 for hit in lines.values() if hit)
    branch_hit = sum(1 for hit in branches.values() if hit)
    report.check(lines and percent(line_hit, len(lines)) >= args.target,
                 f"line coverage {percent(line_hit, len(lines)):.1f}% ({line_hit} of {len(lines)} lines) "
                 f"against {args.target:.0f}%")
    report.check(branches and percent(branch_hit, len(branches)) >= args.target,
                 f"branch coverage {percent(branch_hit, len(branches)):.1f}% ({branch_hit} of {len(branches)} "
                 f"branches) against {args.target:.0f}%")

    # Check that every cover point of the cover modules is in the data and was hit
    expected = []
    for name in sorted(os.listdir(args.cover_dir)):
        if name.endswith(".sv"):
            with open(os.path.join(args.cover_dir, name)) as source:
                text = source.read()
            module = name[:-3]
            expected += [f"{module} {label}" for label in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M)]
            for group in re.findall(r"^\s*covergroup\s+(\w+)", text, re.M):
                if not any(point.startswith(f"{module} {group}.") for point in cover_hits):
                    report.check(False, f"cover point {module} {group}: covergroup not in the data")
    for name in expected:
        if name not in cover_hits:
            report.check(False, f"cover point {name}: not in the data")
    for name in sorted(cover_hits):
        report.check(cover_hits[name] > 0, f"cover point {name}: {cover_hits[name]} hits")

    print(f"coverage: {report.passed} passed, {report.failed} failed")
    return 0 if report.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
