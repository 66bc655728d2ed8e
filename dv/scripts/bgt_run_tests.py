#!/usr/bin/env python3
# Bourget-DSP test runner

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def read_list(path):
    entries = []
    with open(path) as source:
        for line in source:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = line.split()
                entries.append((fields[0], int(fields[1]) if len(fields) > 1 else 1))
    return entries


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as source:
        for line in source:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_one(binary, name, seed, log_dir, plusargs, timeout):
    log_path = os.path.join(log_dir, f"{name}.log")
    command = [binary, f"+TEST={name}", f"+SEED={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2"] + plusargs
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout).returncode
            note = ""
        except subprocess.TimeoutExpired:
            status = -1
            note = f"killed after {timeout} s"
    with open(log_path) as log:
        text = log.read()
    passed = status == 0 and f"bgt_tb: TEST {name} PASSED" in text
    if not passed and not note:
        note = f"exit status {status}" if f"TEST {name} FAILED" not in text else "test failed"
    return name, passed, time.time() - start, log_path, note


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--log-dir", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--tests", default="", help="comma-separated subset")
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    if not os.access(args.binary, os.X_OK):
        print(f"bgt_run_tests: no simulator binary {args.binary}")
        print("0 passed, 1 failed")
        return 1

    tests = read_list(args.list)
    if args.tests:
        wanted = set(args.tests.split(","))
        tests = [entry for entry in tests if entry[0] in wanted]
    known = read_known(args.known)
    os.makedirs(args.log_dir, exist_ok=True)
    print(f"bgt_run_tests: {len(tests)} tests on {args.jobs} jobs, logs in {args.log_dir}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.binary, name, seed, args.log_dir, args.plusargs, args.timeout)
                   for name, seed in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, log_path, note = future.result()
            if passed:
                label = "PASS"
            elif name in known:
                label = "KNOWN"
                note = known[name]
            else:
                label = "FAIL"
            print(f"{label:5s} {name:20s} {seconds:6.1f} s  {note}", flush=True)
            if label == "FAIL":
                print(f"      log {log_path}", flush=True)
            results.append((name, label))

    passed = sum(1 for _, label in results if label == "PASS")
    failed = sum(1 for _, label in results if label == "FAIL")
    known_failed = sum(1 for _, label in results if label == "KNOWN")
    fixed = [name for name, label in results if label == "PASS" and name in known]
    for name in fixed:
        print(f"bgt_run_tests: {name} passes but is listed in known_failures.txt", flush=True)
    if known_failed:
        print(f"bgt_run_tests: {known_failed} known failures, listed in known_failures.txt", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
