#!/usr/bin/env python3
"""Read the final reports of one layout run and fail unless it is routed, clean and timed."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^slack (\S+) (setup|hold) (-?\d+(?:\.\d+)?)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.MULTILINE)
STAT_CELLS = re.compile(r"^\s*(\d+)\s+[-0-9.eE+]+\s+cells$", re.MULTILINE)
STAT_MACROS = re.compile(r"^\s*(\d+)\s+[-0-9.eE+]+\s+(fakeram\S+)$", re.MULTILINE)


def read(path):
    if not os.path.isfile(path):
        sys.exit(f"error: report {path} is missing")
    with open(path) as handle:
        return handle.read()


def layout_figures(path):
    slacks = {}
    unrouted = None
    for line in read(path).splitlines():
        match = SLACK.match(line)
        if match:
            slacks[match.group(1), match.group(2)] = float(match.group(3))
            continue
        match = UNROUTED.match(line)
        if match:
            unrouted = int(match.group(1))
            continue
        if line:
            sys.exit(f"error: {path}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                sys.exit(f"error: {path}: no {check} slack at corner {corner}")
    if unrouted is None:
        sys.exit(f"error: {path}: no count of unrouted nets")
    return slacks, unrouted


def drc_count(log_path, drc_path):
    counts = VIOLATIONS.findall(read(log_path))
    if not counts:
        sys.exit(f"error: {log_path}: no violation count from the detailed router")
    count = int(counts[-1])
    entries = len(DRC_ENTRY.findall(read(drc_path)))
    if entries != count:
        sys.exit(f"error: {drc_path} lists {entries} violations, the router log {count}")
    return count


def synth_cells(path):
    text = read(path)
    cells = STAT_CELLS.findall(text)
    if not cells:
        sys.exit(f"error: {path}: no cell count")
    return int(cells[-1]), sum(int(count) for count, _ in STAT_MACROS.findall(text))


def utilization(path):
    try:
        with open(path) as handle:
            metrics = json.load(handle)
    except (OSError, ValueError) as error:
        sys.exit(f"error: cannot read metrics {path}: {error}")
    key = "finish__design__instance__utilization"
    if not isinstance(metrics.get(key), (int, float)):
        sys.exit(f"error: {path}: no figure for {key}")
    return 100.0 * metrics[key]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, help="flow reports folder of the run")
    parser.add_argument("--logs", required=True, help="flow logs folder of the run")
    args = parser.parse_args()

    slacks, unrouted = layout_figures(os.path.join(args.reports, "6_layout.rpt"))
    drc = drc_count(os.path.join(args.logs, "5_2_route.log"),
                    os.path.join(args.reports, "5_route_drc.rpt"))
    cells, macros = synth_cells(os.path.join(args.reports, "synth_stat.txt"))
    used = utilization(os.path.join(args.logs, "6_report.json"))

    print(f"cells after synthesis  {cells}")
    print(f"macros                 {macros}")
    print(f"utilization            {used:.1f} %")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"{check:5} slack {corner}      {slacks[corner, check]:.1f} ps")
    print(f"unrouted nets          {unrouted}")
    print(f"router DRC violations  {drc}")

    failures = [f"{check} slack {slacks[corner, check]:.1f} ps at {corner}"
                for corner in CORNERS for check in CHECKS if slacks[corner, check] < 0]
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if failures:
        sys.exit("pnr: failed: " + ", ".join(failures))
    print("pnr: passed")


if __name__ == "__main__":
    main()
