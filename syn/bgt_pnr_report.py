#!/usr/bin/env python3
# Bourget-DSP layout results

import argparse
import json
import math
import os
import re
import sys

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")
SLACK_KEYS = [f"{check}_{corner}" for corner in CORNERS for check in CHECKS]
CLOCK_PERIOD_NS = 16.0

# A slack this large is the analyser's infinity, which it gives when no
# path of that check is timed at all.
UNTIMED_SLACK_NS = 1000.0


def unit_paths(work, unit):
    base = os.path.join(work, unit)
    return {
        "signoff": os.path.join(base, "reports", PLATFORM, unit, "base", "6_bgt_signoff.rpt"),
        "route": os.path.join(base, "logs", PLATFORM, unit, "base", "5_2_route.json"),
        "final": os.path.join(base, "logs", PLATFORM, unit, "base", "6_report.log"),
        "sdc": os.path.join(base, "results", PLATFORM, unit, "base", "6_1_fill.sdc"),
    }


def read_signoff(path):
    values = {}
    problems = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            match = re.fullmatch(r"(\w+) (-?[0-9]+\.?[0-9]*(?:e[-+]?[0-9]+)?)", line)
            if not match:
                problems.append(f"unparsed line '{line}'")
                continue
            values[match.group(1)] = float(match.group(2))
    return values, problems


def read_drc(path):
    with open(path) as handle:
        metrics = json.load(handle)
    value = metrics.get("detailedroute__route__drc_errors")
    return None if value is None else int(value)


def read_clock_period(path):
    periods = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"create_clock\b.*-period ([0-9.]+)", line)
            if match:
                periods.append(float(match.group(1)))
    return periods


def is_negative(value):
    # Count -0.000 as negative, because the report rounds to the picosecond.
    return math.copysign(1.0, value) < 0


def check_unit(work, unit):
    paths = unit_paths(work, unit)
    problems = []
    figures = {}

    # Read the sign-off figures of the final report
    if not os.path.isfile(paths["final"]):
        return figures, ["not finished, no final report"]
    if not os.path.isfile(paths["signoff"]):
        return figures, ["no sign-off report"]
    figures, problems = read_signoff(paths["signoff"])
    with open(paths["final"]) as handle:
        if not re.search(r"RCX-0045\] Extract [0-9]+ nets", handle.read()):
            problems.append("slacks not from extracted parasitics")
    for key in ["cells", "area_um2", "unrouted_nets"] + SLACK_KEYS:
        if key not in figures:
            problems.append(f"missing {key}")
    if figures.get("cells", 0) <= 0:
        problems.append("no cells")

    # Read the clock of the final constraints
    if os.path.isfile(paths["sdc"]):
        periods = read_clock_period(paths["sdc"])
        if len(periods) != 1:
            problems.append(f"{len(periods)} clocks in the final constraints")
        elif periods[0] != CLOCK_PERIOD_NS:
            problems.append(f"clock period {periods[0]} ns instead of {CLOCK_PERIOD_NS} ns")
    else:
        problems.append("no final constraints")

    # Read the router violation count
    if os.path.isfile(paths["route"]):
        try:
            drc = read_drc(paths["route"])
        except (ValueError, TypeError) as error:
            drc = None
            problems.append(f"unreadable route metrics ({error})")
        if drc is None:
            problems.append("no DRC count in the route metrics")
        else:
            figures["drc"] = drc
    else:
        problems.append("no route metrics")

    # Judge the figures
    for key in SLACK_KEYS:
        if key not in figures:
            continue
        if is_negative(figures[key]):
            problems.append(f"{key} slack {figures[key]:.3f} ns")
        elif figures[key] >= UNTIMED_SLACK_NS:
            problems.append(f"{key} has no timed path")
    if figures.get("unrouted_nets", 0) != 0:
        problems.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures.get("drc", 0) != 0:
        problems.append(f"{figures['drc']} router DRC violations")
    return figures, problems


def format_figure(figures, key, pattern):
    return pattern.format(figures[key]) if key in figures else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("units", nargs="+", help="unit, or unit=NAME:VALUE:... for its parameters")
    args = parser.parse_args()

    slack_header = [key.replace("_", " ") for key in SLACK_KEYS]
    header = ("unit", "params", "cells", "area um2", *slack_header, "unrouted", "DRC")
    row_format = ("{:<20} {:<16} {:>7} {:>10} " + " ".join(f"{{:>{len(name)}}}" for name in slack_header)
                  + " {:>8} {:>5}")
    print(f"pnr: reading the reports of {len(args.units)} units in {args.work}")
    print(row_format.format(*header))
    passed = 0
    failed = 0
    verdicts = []
    for entry in args.units:
        unit, _, params = entry.partition("=")
        params = " ".join(params.split(":")) if params else "full"
        try:
            figures, problems = check_unit(args.work, unit)
        except (OSError, ValueError) as error:
            figures, problems = {}, [f"unreadable reports ({error})"]
        print(row_format.format(
            unit, params,
            format_figure(figures, "cells", "{:.0f}"),
            format_figure(figures, "area_um2", "{:.0f}"),
            *(format_figure(figures, key, "{:.3f}") for key in SLACK_KEYS),
            format_figure(figures, "unrouted_nets", "{:.0f}"),
            format_figure(figures, "drc", "{}")))
        if problems:
            failed += 1
            verdicts.append(f"FAIL  {unit}: " + ", ".join(problems))
        else:
            passed += 1
            verdicts.append(f"PASS  {unit}")
    for verdict in verdicts:
        print(verdict)
    print(f"pnr: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
