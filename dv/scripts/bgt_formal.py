#!/usr/bin/env python3
# Bourget-DSP formal proofs

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FORMAL_DIR = os.path.join(REPO, "dv", "formal")
TIME_LIMIT = 150

BASE_TOOLS = ["sby", "yosys", "yosys-smtbmc", "yosys-abc"]
SOLVER_TOOLS = {
    "yices": "yices-smt2",
    "bitwuzla": "bitwuzla",
    "boolector": "boolector",
    "z3": "z3",
}


def sby_sections(path):
    sections = {}
    name = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            header = re.match(r"^\[(\w+)\]\s*$", line)
            if header:
                name = header.group(1)
                sections[name] = []
            elif name and line.strip() and not line.lstrip().startswith("#"):
                sections[name].append(line.strip())
    return sections


def task_lines(lines, task, tasks):
    # Keep the lines of one task: untagged lines and lines tagged with it
    kept = []
    for line in lines:
        tagged = re.match(r"^([\w ~]+):\s+(.*)$", line)
        tags = tagged.group(1).split() if tagged else []
        if tags and all(tag.lstrip("~") in tasks for tag in tags):
            if task in tags or any(tag.startswith("~") and tag[1:] != task for tag in tags):
                kept.append(tagged.group(2))
        else:
            kept.append(line)
    return kept


def list_proofs():
    proofs = []
    for name in sorted(os.listdir(FORMAL_DIR)):
        if not name.endswith(".sby"):
            continue
        path = os.path.join(FORMAL_DIR, name)
        sections = sby_sections(path)
        tasks = [line.split()[0] for line in sections.get("tasks", [])] or [""]
        for task in tasks:
            options = task_lines(sections.get("options", []), task, tasks)
            engines = task_lines(sections.get("engines", []), task, tasks)
            mode = next((line.split()[1] for line in options if line.startswith("mode ")), "")
            depth = next((line.split()[1] for line in options if line.startswith("depth ")), "20")
            proofs.append({
                "file": name,
                "task": task,
                "name": name[len("bgt_"):-len(".sby")] + (" " + task if task else ""),
                "mode": mode,
                "depth": depth,
                "engine": engines[0] if engines else "",
            })
    return proofs


def missing_tools(proofs):
    needed = list(BASE_TOOLS)
    for proof in proofs:
        for solver, tool in SOLVER_TOOLS.items():
            if re.search(r"\b%s\b" % solver, proof["engine"]) and tool not in needed:
                needed.append(tool)
    return [tool for tool in needed if shutil.which(tool) is None]


def describe(proof):
    if proof["mode"] == "bmc":
        return "%s, bounded to depth %s" % (proof["engine"], proof["depth"])
    if proof["engine"].startswith("smtbmc"):
        return "%s, k-induction at depth %s" % (proof["engine"], proof["depth"])
    return "%s, unbounded" % proof["engine"]


def result_of(proof, logfile):
    # Read the verdict that the proof's mode calls for
    if not os.path.exists(logfile):
        return False, "no log"
    with open(logfile) as handle:
        text = handle.read()
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    if not done:
        return False, "no DONE line in the log"
    if done.group(1) != "PASS":
        return False, "status %s" % done.group(1)
    if proof["mode"] == "prove":
        if proof["engine"].startswith("smtbmc"):
            if "successful proof by k-induction" not in text:
                return False, "no k-induction result line"
        elif not re.search(r"summary: engine_\d+ \(abc pdr\) returned PASS", text):
            return False, "no pdr result line"
    elif proof["mode"] == "bmc":
        if not re.search(r"summary: engine_\d+ \(smtbmc[^)]*\) returned pass", text):
            return False, "no bounded result line"
    else:
        return False, "mode %r is neither prove nor bmc" % proof["mode"]
    return True, describe(proof)


def run_proof(proof, build_dir):
    workdir = os.path.join(build_dir, proof["name"].replace(" ", "_"))
    # Let sby run one solver at a time, so that the jobs limit counts processes
    command = ["sby", "-j", "1", "-f", "-d", workdir, proof["file"]]
    if proof["task"]:
        command.append(proof["task"])
    start = time.time()

    # Run sby in its own process group so that a time-out also stops its solvers
    process = subprocess.Popen(command, cwd=FORMAL_DIR, stdout=subprocess.DEVNULL,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        process.wait(timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        return proof, False, "no result within %d s" % TIME_LIMIT, time.time() - start, workdir
    passed, detail = result_of(proof, os.path.join(workdir, "logfile.txt"))

    # Refuse a proof whose cut point no longer names a wire
    design_log = os.path.join(workdir, "model", "design.log")
    if passed and os.path.exists(design_log):
        with open(design_log) as handle:
            if re.search(r"Selection .* did not match", handle.read()):
                passed, detail = False, "a script selection matched nothing"
    return proof, passed, detail, time.time() - start, workdir


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of dv/formal")
    parser.add_argument("--build", default=os.path.join(REPO, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="run the proofs whose name contains this")
    arguments = parser.parse_args()

    proofs = [proof for proof in list_proofs() if arguments.only in proof["name"]]
    if not proofs:
        print("formal: no proof found in %s" % FORMAL_DIR)
        print("formal: 0 passed, 1 failed")
        return 1

    # Check the tools before starting
    absent = missing_tools(proofs)
    if absent:
        print("formal: missing tools: %s" % ", ".join(absent))
        print("formal: 0 passed, %d failed" % len(proofs))
        return 1

    os.makedirs(arguments.build, exist_ok=True)
    print("formal: %d proofs, %d at a time, work folders in %s" %
          (len(proofs), arguments.jobs, arguments.build))

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        runs = [pool.submit(run_proof, proof, arguments.build) for proof in proofs]
        for finished in concurrent.futures.as_completed(runs):
            proof, ok, detail, seconds, workdir = finished.result()
            if ok:
                passed += 1
                print("PASS  %-28s %5.1f s  %s" % (proof["name"], seconds, detail), flush=True)
            else:
                failed += 1
                print("FAIL  %-28s %5.1f s  %s (log %s/logfile.txt)" %
                      (proof["name"], seconds, detail, workdir), flush=True)

    print("formal: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
