#!/usr/bin/env python3
"""Run the SymbiYosys proofs under dv/formal and report one line for each."""

import argparse
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FORMAL_DIR = os.path.join(ROOT, "dv", "formal")


def split_name(name):
    unit, _, task = name.partition(".")
    return unit, task


def sby_file(unit):
    return os.path.join(FORMAL_DIR, unit, unit + ".sby")


def read_config(unit, task):
    """Options and engines of one task, as sby resolves them."""
    command = ["sby", "--dumpcfg", sby_file(unit)] + ([task] if task else [])
    text = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=True).stdout
    options = {}
    engines = []
    section = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("["):
            section = line.strip("[]").split()[0]
        elif section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines":
            engines.append(line)
    return options, engines


def describe(options, engines):
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode != "prove":
        sys.exit(f"error: mode '{mode}' is neither prove nor bmc")
    kinds = []
    for engine in engines:
        words = engine.split()
        if words[0] == "abc" and words[1:2] == ["pdr"]:
            kinds.append("pdr")
        elif words[0] == "smtbmc":
            kinds.append(f"k-induction to depth {depth}")
        else:
            kinds.append(" ".join(words))
    return "unbounded, " + " or ".join(kinds)


def run(name, build_dir):
    unit, task = split_name(name)
    if not os.path.isfile(sby_file(unit)):
        sys.exit(f"error: {sby_file(unit)} not found")
    options, engines = read_config(unit, task)
    kind = describe(options, engines)
    workdir = os.path.join(build_dir, name)
    log_path = os.path.join(build_dir, name + ".log")
    result_path = os.path.join(build_dir, name + ".result")
    if os.path.exists(result_path):
        os.remove(result_path)
    command = ["sby", "-f", "-d", workdir, sby_file(unit)] + ([task] if task else [])
    start = time.monotonic()
    with open(log_path, "w") as log:
        code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    status = "ERROR"
    status_path = os.path.join(workdir, "status")
    if os.path.isfile(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
        if words:
            status = words[0]
    if status == "PASS" and code != 0:
        status = "ERROR"
    line = f"formal {name:<16} {status:<8} {kind}, {seconds:.0f} s"
    if status != "PASS":
        line += f", log in {log_path}"
    with open(result_path, "w") as handle:
        handle.write(line + "\n")
    print(line, flush=True)
    return 0 if status == "PASS" else 1


def summary(names, build_dir):
    failed = 0
    print("formal results:")
    for name in names:
        result_path = os.path.join(build_dir, name + ".result")
        if os.path.isfile(result_path):
            with open(result_path) as handle:
                line = handle.read().strip()
        else:
            line = f"formal {name:<16} MISSING  no result was written"
        words = line.split()
        if len(words) < 3 or words[2] != "PASS":
            failed += 1
        print("  " + line)
    if failed:
        print(f"formal: {failed} of {len(names)} proofs failed or did not finish")
        return 1
    print(f"formal: all {len(names)} proofs passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("run", "summary"))
    parser.add_argument("names", nargs="+", help="proof names, unit or unit.task")
    parser.add_argument("--build-dir", required=True)
    args = parser.parse_args()
    os.makedirs(args.build_dir, exist_ok=True)
    if args.action == "run":
        return max(run(name, args.build_dir) for name in args.names)
    return summary(args.names, args.build_dir)


if __name__ == "__main__":
    sys.exit(main())
