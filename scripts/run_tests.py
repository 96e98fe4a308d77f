#!/usr/bin/env python3
"""Build the Verilator test benches and run the regression list."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "--timescale", "1ns/1ps",
    # Light C++ optimization: the builds take most of the run time, and -O1 on the evaluation
    # code keeps the tests about as fast as the default -Os.
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0",
    "rtl/lint/verilator.vlt",
]
RUN_FLAGS = ["+verilator+rand+reset+2"]
STATUSES = ("must-pass", "known-issue")

# lines the Verilator runtime adds after the test has finished
TRAILER = re.compile(r"^- (.*: Verilog \$finish|S i m u l a t i o n   R e p o r t|Verilator: )")


def read_table(path, min_columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = shlex.split(line.split("#", 1)[0])
            if not fields:
                continue
            if len(fields) < min_columns:
                sys.exit(f"{path}:{number}: expected at least {min_columns} columns")
            rows.append((number, fields))
    return rows


def read_builds(path):
    builds = {}
    for number, fields in read_table(path, 3):
        name, top, sources, flags = fields[0], fields[1], fields[2], fields[3:]
        if name in builds:
            sys.exit(f"{path}:{number}: build {name} defined twice")
        source_args = []
        for source in sources.split(","):
            if not os.path.isfile(os.path.join(ROOT, source)):
                sys.exit(f"{path}:{number}: {source} not found")
            source_args += ["-f", source] if source.endswith(".f") else [source]
        builds[name] = {"top": top, "args": source_args + flags}
    return builds


def read_tests(path, builds):
    tests = {}
    for number, fields in read_table(path, 4):
        name, build, status = fields[0], fields[1], fields[-1]
        plusargs = [arg for arg in fields[2:-1] if arg != "-"]
        if name in tests:
            sys.exit(f"{path}:{number}: test {name} listed twice")
        if build not in builds:
            sys.exit(f"{path}:{number}: unknown build {build}")
        if status not in STATUSES:
            sys.exit(f"{path}:{number}: status must be one of {', '.join(STATUSES)}")
        tests[name] = {"build": build, "plusargs": plusargs, "status": status}
    return tests


def build(name, spec, build_dir, jobs):
    out = os.path.join(build_dir, name)
    os.makedirs(out, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", spec["top"],
               "--Mdir", os.path.join(out, "obj"), "-o", "sim", "-j", str(jobs), *spec["args"]]
    start = time.monotonic()
    with open(os.path.join(out, "build.log"), "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0, time.monotonic() - start


def run(name, test, build_dir, timeout):
    work = os.path.join(build_dir, "run", name)
    os.makedirs(work, exist_ok=True)
    plusargs = [arg.replace("{root}", ROOT) for arg in test["plusargs"]]
    command = [os.path.join(build_dir, test["build"], "obj", "sim"), *RUN_FLAGS, *plusargs]
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, timeout=timeout)
        stdout, stderr = result.stdout, result.stderr
    except subprocess.TimeoutExpired as expired:
        result, stdout, stderr = None, expired.stdout, expired.stderr
    stdout = (stdout or b"").decode(errors="replace")
    stderr = (stderr or b"").decode(errors="replace")
    lines = [line.strip() for line in stdout.splitlines()]
    lines = [line for line in lines if line and not TRAILER.match(line)]
    last = lines[-1] if lines else ""
    if result is None:
        reason = f"time-out after {timeout:g} s"
    elif result.returncode != 0:
        reason = f"exit status {result.returncode}"
    elif last != "TEST PASSED":
        reason = f"last line {last!r}" if last else "no output"
    else:
        reason = None
    with open(os.path.join(work, "test.log"), "w") as log:
        log.write(shlex.join(command) + "\n" + stdout + stderr)
    return reason, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "sim"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "list.txt"))
    parser.add_argument("--builds", default=os.path.join(ROOT, "dv", "tests", "builds.txt"))
    parser.add_argument("--only", action="append", default=[], metavar="TEST")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)
    jobs = max(1, args.jobs)

    builds = read_builds(args.builds)
    tests = read_tests(args.list, builds)
    for name in args.only:
        if name not in tests:
            sys.exit(f"unknown test {name}")
    selected = {name: tests[name] for name in (args.only or tests)}
    if not selected:
        sys.exit("no tests selected")

    # builds, each compiled once
    needed = sorted({test["build"] for test in selected.values()})
    workers = min(jobs, len(needed))
    built = {}
    with ThreadPoolExecutor(workers) as pool:
        futures = {pool.submit(build, name, builds[name], build_dir, max(1, jobs // workers)): name
                   for name in needed}
        for future in as_completed(futures):
            name = futures[future]
            built[name], seconds = future.result()
            state = "built" if built[name] else "BUILD FAILED"
            print(f"{state:12} {name} ({seconds:.0f} s)", flush=True)

    # tests
    results = {}
    with ThreadPoolExecutor(jobs) as pool:
        futures = {}
        for name, test in selected.items():
            if built[test["build"]]:
                futures[pool.submit(run, name, test, build_dir, args.timeout)] = name
            else:
                results[name] = f"build {test['build']} failed"
                print(f"FAIL  {name}: {results[name]}", flush=True)
        for future in as_completed(futures):
            name = futures[future]
            results[name], seconds = future.result()
            test = selected[name]
            tag = " [known issue]" if test["status"] == "known-issue" else ""
            if results[name] is None:
                print(f"PASS  {name}{tag} ({seconds:.1f} s)", flush=True)
            else:
                print(f"FAIL  {name}{tag}: {results[name]}", flush=True)

    required = [name for name, test in selected.items() if test["status"] == "must-pass"]
    known = [name for name, test in selected.items() if test["status"] == "known-issue"]
    failed = [name for name in required if results[name] is not None]
    known_failing = [name for name in known if results[name] is not None]
    print(f"known issues: {len(known)} run, {len(known_failing)} failing")
    print(f"{len(required) - len(failed)} passed, {len(failed)} failed")
    if failed or (args.only and known_failing):
        sys.exit(1)


if __name__ == "__main__":
    main()
