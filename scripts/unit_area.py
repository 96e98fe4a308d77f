#!/usr/bin/env python3
"""Sum cells, flops and macros per top-level unit from a hierarchical Yosys stat report."""

import argparse
import re
import sys

MODULE = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
CELL = re.compile(r"^\s*(\d+)\s+[-0-9.eE+]+\s+(\S+)$")
SUBMODULE = re.compile(r"^\s*(\d+)\s+-\s+(\S+\$\S+)$")
FLOP = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")


def parse(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                if name == "design hierarchy":
                    current = None
                    continue
                current = {"cells": None, "flops": 0, "macros": 0, "children": []}
                modules[name] = current
                continue
            if current is None:
                continue
            match = CELLS.match(line)
            if match:
                current["cells"] = int(match.group(1))
                continue
            match = SUBMODULE.match(line)
            if match:
                current["children"] += [match.group(2)] * int(match.group(1))
                continue
            match = CELL.match(line)
            if match:
                count, cell = int(match.group(1)), match.group(2)
                if cell.startswith("fakeram"):
                    current["macros"] += count
                elif FLOP.match(cell):
                    current["flops"] += count
    for name, module in modules.items():
        if module["cells"] is None:
            sys.exit(f"{path}: no cell count for module {name}")
    return modules


def total(modules, name):
    if name not in modules:
        sys.exit(f"submodule {name} has no section in the report")
    module = modules[name]
    sums = [module["cells"], module["flops"], module["macros"]]
    for child in module["children"]:
        for index, value in enumerate(total(modules, child)):
            sums[index] += value
    return sums


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report")
    parser.add_argument("--top", default="ptg_gate")
    args = parser.parse_args()
    modules = parse(args.report)
    if args.top not in modules:
        sys.exit(f"{args.report}: no section for the top {args.top}")

    # units of the same kind, such as the two extractors, are listed once each by instance
    rows = []
    for child in modules[args.top]["children"]:
        instance = child.split("$", 1)[1].removeprefix(args.top + ".")
        rows.append((instance, *total(modules, child)))
    top = modules[args.top]
    rows.append(("(top level, flattened units)", top["cells"], top["flops"], top["macros"]))
    rows.sort(key=lambda row: -row[1])

    print("| Unit instance | Cells | Flops | Macros |")
    print("| --- | ---: | ---: | ---: |")
    for instance, cells, flops, macros in rows:
        print(f"| `{instance}` | {cells:,} | {flops:,} | {macros:,} |")
    cells, flops, macros = total(modules, args.top)
    print(f"| whole block | {cells:,} | {flops:,} | {macros:,} |")


if __name__ == "__main__":
    main()
