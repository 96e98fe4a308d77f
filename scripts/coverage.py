#!/usr/bin/env python3
"""Merge the coverage data of a regression and judge it by unit, for the block and by cover point."""

import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
THRESHOLD = 90.0
KINDS = ("line", "branch")
COVER_NAME = re.compile(r"``((?:ptg_\w+_cover|\w+_cg)\.\w+)``")


def read_results(build_dir):
    path = os.path.join(build_dir, "results.tsv")
    if not os.path.isfile(path):
        sys.exit(f"error: {path} is missing, run make test first")
    results = {}
    with open(path) as handle:
        next(handle)
        for line in handle:
            name, build, status, result = line.rstrip("\n").split("\t")
            results[name] = (build_dir, build, status, result)
    return results


def listed_tests(path):
    names = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                names.append(fields[0])
    return names


def parse_point(text):
    fields = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        fields[key] = value
    return fields


def cover_counts(points):
    """Counts of each cover point: one per cover property, one per bin of a covergroup."""
    covers = collections.defaultdict(list)
    for key, count in points.items():
        if key[0] == "user":
            covers[f"{key[1]}.{key[2]}"].append(("", count))
        elif key[0] == "covergroup":
            covers[key[1]].append((key[2], count))
    return covers


def read_points(path):
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            match = pattern.match(line.rstrip("\n"))
            if not match:
                sys.exit(f"error: {path}:{number}: line not understood")
            fields = parse_point(match.group(1))
            kind = fields.get("t")
            if kind in KINDS:
                key = (kind, fields["f"], int(fields["l"]), fields["n"], fields.get("o", ""))
            elif not fields.get("f", "").startswith("dv/cover/"):
                continue
            elif kind == "user":
                key = ("user", fields["page"].split("/", 1)[1], fields.get("o", ""))
            elif kind == "covergroup":
                group = fields["page"].split("/", 1)[1]
                point = fields["h"].split(".")[1]
                key = ("covergroup", f"{group}.{point}", fields.get("bin", ""))
            else:
                continue
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    """Entries of file, kind and line text, each followed by its reason on indented lines."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            if text[0].isspace():
                if not exclusions:
                    sys.exit(f"error: {path}:{number}: reason without an entry")
                exclusions[-1]["reason"] += " " + text.strip()
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or fields[1] not in KINDS:
                sys.exit(f"error: {path}:{number}: expected file, kind ({' or '.join(KINDS)}) "
                         "and line text")
            exclusions.append({"file": fields[0], "kind": fields[1], "text": fields[2].strip(),
                               "reason": "", "number": number})
    for entry in exclusions:
        if not entry["reason"]:
            sys.exit(f"error: {path}:{entry['number']}: no reason given")
    return exclusions


def place_exclusions(exclusions, path, errors):
    """Line number of each entry: the one line whose text, or whose trailing comment, it gives."""
    for entry in exclusions:
        source = os.path.join(ROOT, entry["file"])
        if not os.path.isfile(source):
            errors.append(f"{path}:{entry['number']}: {entry['file']} does not exist")
            continue
        with open(source, encoding="latin-1") as handle:
            lines = [number for number, line in enumerate(handle, 1)
                     if line.strip() == entry["text"]
                     or line.rstrip().endswith("// " + entry["text"])]
        if len(lines) != 1:
            errors.append(f"{path}:{entry['number']}: '{entry['text']}' matches "
                          f"{len(lines) or 'no'} lines of {entry['file']}")
        else:
            entry["line"] = lines[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "sim"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "list.txt"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "cover", "exclusions.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc", "test_plan.rst"))
    parser.add_argument("--also", action="append", default=[], metavar="BUILD_DIR",
                        help="a further build folder of the same RTL, whose results replace those "
                             "of the folders before it; the report goes to the last folder")
    parser.add_argument("--by-test", action="store_true",
                        help="list the passing tests that reach each cover point")
    args = parser.parse_args()
    folders = [os.path.abspath(folder) for folder in [args.build_dir, *args.also]]
    out = os.path.join(folders[-1], "coverage")
    os.makedirs(out, exist_ok=True)

    # data of every passing test
    tests = listed_tests(args.list)
    results = {}
    for folder in folders:
        results.update(read_results(folder))
    unrun = [name for name in tests if name not in results]
    if unrun:
        sys.exit(f"error: {len(unrun)} listed tests have no result ({', '.join(unrun[:5])}), "
                 "run the whole list with make test")
    files, errors = [], []
    for name in tests:
        folder, build, status, result = results[name]
        data = os.path.join(folder, "run", name, "coverage.dat")
        binary = os.path.join(folder, build, "obj", "sim")
        if result != "pass":
            print(f"not counted: {name} ({status}) did not pass")
        elif not os.path.isfile(data):
            errors.append(f"{name} passed but wrote no coverage data")
        elif os.path.getmtime(data) < os.path.getmtime(binary):
            errors.append(f"{name} ran before the last build of {build}, run it again")
        else:
            files.append(data)
    if not files:
        errors.append("no coverage data")
        files = []
    for error in errors:
        print(f"error: {error}")
    if errors:
        sys.exit(1)

    if args.by_test:
        reached = collections.defaultdict(list)
        for data in files:
            test = os.path.basename(os.path.dirname(data))
            for name, counts in cover_counts(read_points(data)).items():
                if any(count for _, count in counts):
                    reached[name].append(test)
        for name in sorted(reached):
            print(f"{name}: {', '.join(sorted(reached[name]))}")
        return

    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged, *files], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # line and branch points of the RTL units, less the exclusions
    exclusions = read_exclusions(args.exclusions)
    place_exclusions(exclusions, args.exclusions, errors)
    excluded = {(entry["file"], entry["line"], entry["kind"]): entry
                for entry in exclusions if "line" in entry}
    used = set()
    units = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for key, count in points.items():
        if key[0] not in KINDS:
            continue
        kind, path, line = key[0], key[1], key[2]
        if not path.startswith("rtl/") or path.startswith("rtl/chk/"):
            continue
        if (path, line, kind) in excluded:
            used.add((path, line, kind))
            continue
        units[path][kind][1] += 1
        units[path][kind][0] += count > 0
    for place, entry in excluded.items():
        if place not in used:
            errors.append(f"{args.exclusions}:{entry['number']}: line {entry['line']} of "
                          f"{entry['file']} has no {entry['kind']} point")

    print(f"{'unit':34} {'lines':>17} {'branches':>17}")
    total = {kind: [0, 0] for kind in KINDS}
    low = []
    for path in sorted(units):
        cells = []
        for kind in KINDS:
            hit, count = units[path][kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:5}/{count:<5} {percent(hit, count):5.1f}%")
            if percent(hit, count) < THRESHOLD:
                low.append(path)
        print(f"{os.path.basename(path):34} {cells[0]:>17} {cells[1]:>17}")
    cells = [f"{hit:5}/{count:<5} {percent(hit, count):5.1f}%" for hit, count in total.values()]
    print(f"{'block':34} {cells[0]:>17} {cells[1]:>17}")
    if low:
        print(f"units under {THRESHOLD:g}%: {', '.join(sorted({os.path.basename(p) for p in low}))}")
    for kind in KINDS:
        if percent(*total[kind]) < THRESHOLD:
            errors.append(f"block {kind} coverage {percent(*total[kind]):.1f}% is under "
                          f"{THRESHOLD:g}%")

    # cover points: every one in the data and in the plan, and every one hit
    covers = cover_counts(points)
    with open(args.plan) as handle:
        planned = set(COVER_NAME.findall(handle.read()))
    for name in sorted(planned - set(covers)):
        errors.append(f"cover point {name} of the test plan is not in the coverage data")
    for name in sorted(set(covers) - planned):
        errors.append(f"cover point {name} is not in the test plan")
    missed = []
    for name in sorted(covers):
        empty = [bin_name for bin_name, count in covers[name] if count == 0]
        if empty:
            missed.append(name)
            bins = f" (bins {', '.join(sorted(empty))})" if any(empty) else ""
            errors.append(f"cover point {name} never hit{bins}")
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit, "
          f"{len(files)} tests merged")

    for error in errors:
        print(f"error: {error}")
    print(f"coverage: {'FAILED' if errors else 'passed'}, annotated sources in {out}/annotated")
    if errors:
        sys.exit(1)


if __name__ == "__main__":
    main()
