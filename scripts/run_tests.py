#!/usr/bin/env python3
"""Build the Verilator test benches and run the regression list."""

import argparse
import collections
import json
import os
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "--timescale", "1ns/1ps",
    # Light C++ optimization: the builds take most of the run time, and -O1 on the evaluation
    # code keeps the tests about as fast as the default -Os. The runtime library is optimized in
    # full, because every assertion calls into it and ccache compiles it once per run.
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O2",
    "-MAKEFLAGS", "OBJCACHE=ccache",
    "rtl/lint/verilator.vlt",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/cover/coverage.vlt"]
RUN_FLAGS = ["+verilator+rand+reset+2"]
COVERAGE_FILE = "coverage.dat"
STATUSES = ("must-pass", "known-issue")
TAIL_LINES = 20
STOP_SECONDS = 10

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


def list_size(path):
    """Bytes of source behind a file or a file list, a first guess at its build time."""
    if not path.endswith(".f"):
        return os.path.getsize(os.path.join(ROOT, path))
    total = 0
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            entry = line.split("//", 1)[0].strip()
            if entry and not entry.startswith(("-", "+")) and os.path.isfile(
                    os.path.join(ROOT, entry)):
                total += list_size(entry)
    return total


def read_builds(path):
    builds = {}
    for number, fields in read_table(path, 3):
        name, top, sources, flags = fields[0], fields[1], fields[2], fields[3:]
        if name in builds:
            sys.exit(f"{path}:{number}: build {name} defined twice")
        source_args, size = [], 0
        for source in sources.split(","):
            if not os.path.isfile(os.path.join(ROOT, source)):
                sys.exit(f"{path}:{number}: {source} not found")
            source_args += ["-f", source] if source.endswith(".f") else [source]
            size += list_size(source)
        builds[name] = {"top": top, "args": source_args + flags, "size": size}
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


class Tokens:
    """A GNU make jobserver: every build or run holds one token, and a build's make takes spare
    tokens for parallel compiles, so builds and runs together never use more than the jobs.

    Started from a make that has a jobserver, the runner joins it instead, so that the phases of
    make ci share their jobs. The slot that make holds for the runner then becomes a token of
    its own, which the workers take before any token of the shared pool.
    """

    def __init__(self, count):
        auth = inherited_jobserver()
        self.writers = {}
        if auth is None:
            self.read, self.write = os.pipe()
            os.write(self.write, b"+" * count)
            auth = f"{self.read},{self.write}"
        else:
            own_read, own_write = os.pipe()
            os.set_blocking(own_read, False)
            os.write(own_write, b"+")
            self.writers[own_read] = own_write
            if auth.startswith("fifo:"):
                self.read = self.write = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            else:
                self.read, self.write = (int(fd) for fd in auth.split(","))
        self.writers[self.read] = self.write
        self.fds = () if auth.startswith("fifo:") else (self.read, self.write)
        self.makeflags = f"-j{count} --jobserver-auth={auth}"

    def take(self):
        # make sets the shared pipe non-blocking, so wait for a token with select
        while True:
            ready, _, _ = select.select(list(self.writers), [], [])
            for source in self.writers:
                if source not in ready:
                    continue
                try:
                    token = os.read(source, 1)
                except BlockingIOError:
                    continue
                if token:
                    return source, token

    def give(self, token):
        source, byte = token
        os.write(self.writers[source], byte)


def inherited_jobserver():
    """The jobserver of a make above this process, None when there is none or it is closed."""
    found = re.findall(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
    if not found:
        return None
    auth = found[-1]
    if auth.startswith("fifo:"):
        return auth if os.path.exists(auth[5:]) else None
    try:
        read, write = (int(fd) for fd in auth.split(","))
        os.fstat(read)
        os.fstat(write)
    except (ValueError, OSError):
        return None
    return auth


def execute(command, cwd, stdout, stderr, timeout=None, tokens=None, env=None):
    """Run a command and return its exit status (None on time-out), wall and CPU seconds."""
    start = time.monotonic()
    fds = ()
    if tokens:
        env = dict(env or os.environ, MAKEFLAGS=tokens.makeflags)
        fds = tokens.fds
    process = subprocess.Popen(command, cwd=cwd, stdout=stdout, stderr=stderr, env=env,
                               pass_fds=fds, start_new_session=True)
    expired = []

    def stop():
        expired.append(True)
        end_group(process.pid)

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        if timer:
            timer.cancel()
            timer.join()
        # End what is left of the group, because a leader killed by a signal leaves its
        # children running (Verilator its make).
        end_group(process.pid)
    timed_out = bool(expired)
    cpu = usage.ru_utime + usage.ru_stime
    return None if timed_out else process.returncode, time.monotonic() - start, cpu


def end_group(leader):
    """Kill every process of a group but make, until the makes have ended by themselves, and
    after some seconds the whole group. A make that is killed, even by SIGTERM, loses the
    jobserver tokens of its jobs for the rest of the make above it, but one whose jobs fail
    gives them back."""
    deadline = time.monotonic() + STOP_SECONDS
    while time.monotonic() < deadline:
        members = group_members(leader)
        if not members:
            return
        for pid, name in members:
            if name not in ("make", "gmake"):
                kill(pid)
        time.sleep(0.05)
    kill(-leader)


def group_members(group):
    """The processes of a group that have not ended, as pairs of pid and command name."""
    members = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                stat = handle.read()
        except OSError:
            continue
        name, fields = stat[stat.index("(") + 1:stat.rindex(")")], stat[stat.rindex(")") + 2:]
        state, _, member_group = fields.split()[:3]
        if int(member_group) == group and state != "Z":
            members.append((int(entry), name))
    return members


def kill(pid):
    try:
        os.kill(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def failure(status, timeout):
    """Why a command failed, from the status that execute returns, or None when it passed."""
    if status is None:
        return f"time-out after {timeout:g} s"
    if status < 0:
        return f"killed by signal {-status}"
    if status != 0:
        return f"exit status {status}"
    return None


def tail(path):
    """The last lines of a log, indented to stand below the failure that they explain."""
    try:
        with open(path, errors="replace") as handle:
            lines = [f"{path}:", *(line.rstrip() for line in collections.deque(handle, TAIL_LINES))]
    except OSError as error:
        lines = [f"no log, {error}"]
    return "".join(f"\n    {line}" for line in lines)


def compiler_cache(cache_dir):
    """Environment for ccache, whose folder lies in the build folder so that a clean build starts
    empty. Paths below the folder that holds the cache are hashed relative to the compile
    folder, so copies of the sources under it share their objects."""
    if shutil.which("ccache") is None:
        sys.exit("error: ccache not found on PATH")
    os.makedirs(cache_dir, exist_ok=True)
    return dict(os.environ, CCACHE_DIR=cache_dir, CCACHE_BASEDIR=os.path.dirname(cache_dir),
                CCACHE_NOHASHDIR="1")


def build(name, spec, build_dir, tokens, coverage, cache, timeout, apart=False):
    out = os.path.join(build_dir, name)
    os.makedirs(out, exist_ok=True)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    command = ["verilator", *flags, "--top-module", spec["top"],
               "--Mdir", os.path.join(out, "obj"), "-o", "sim", *spec["args"]]
    commands = [command]
    if apart:
        # Verilator holds its whole design in memory while its make runs, several GB for a
        # gate-level netlist, so the model is compiled by a make of its own after Verilator ends.
        command[command.index("--binary")] = "--main"
        command.insert(1, "--exe")
        options = [value for flag, value in zip(command, command[1:]) if flag == "-MAKEFLAGS"]
        commands.append(["make", "-C", os.path.join(out, "obj"), "-f", f"V{spec['top']}.mk",
                         *options])
    wall = cpu = 0.0
    with open(os.path.join(out, "build.log"), "w") as log:
        for step in commands:
            log.write(shlex.join(step) + "\n")
            log.flush()
            status, step_wall, step_cpu = execute(step, ROOT, log, subprocess.STDOUT,
                                                  timeout - wall, tokens, cache)
            wall, cpu = wall + step_wall, cpu + step_cpu
            if status != 0:
                break
        reason = failure(status, timeout)
        if reason:
            log.write(f"build failed, {reason}\n")
    return reason, wall, cpu


def run(name, test, build_dir, timeout):
    work = os.path.join(build_dir, "run", name)
    os.makedirs(work, exist_ok=True)
    for stale in (COVERAGE_FILE, "stdout.txt", "stderr.txt"):
        if os.path.exists(os.path.join(work, stale)):
            os.remove(os.path.join(work, stale))
    plusargs = [arg.replace("{root}", ROOT) for arg in test["plusargs"]]
    command = [os.path.join(build_dir, test["build"], "obj", "sim"), *RUN_FLAGS,
               f"+verilator+coverage+file+{COVERAGE_FILE}", *plusargs]
    with open(os.path.join(work, "stdout.txt"), "w+b") as out, \
            open(os.path.join(work, "stderr.txt"), "w+b") as err:
        status, wall, cpu = execute(command, work, out, err, timeout)
        out.seek(0)
        err.seek(0)
        stdout = out.read().decode(errors="replace")
        stderr = err.read().decode(errors="replace")
    os.remove(os.path.join(work, "stdout.txt"))
    os.remove(os.path.join(work, "stderr.txt"))
    lines = [line.strip() for line in stdout.splitlines()]
    lines = [line for line in lines if line and not TRAILER.match(line)]
    last = lines[-1] if lines else ""
    reason = failure(status, timeout)
    if reason is None and last != "TEST PASSED":
        reason = f"last line {last!r}" if last else "no output"
    with open(os.path.join(work, "test.log"), "w") as log:
        log.write(shlex.join(command) + "\n" + stdout + stderr)
    return reason, wall, cpu


class Scheduler:
    """Hands out builds and runs, the longest path first, to a fixed number of workers.

    A build weighs its own CPU time plus that of its longest run, and a run its own CPU time,
    taken from the last regression in the build folder or else from the table of times in the
    repository. Without either the source size of a build stands in for its time and for the time
    of each of its runs, since the large testbenches also run longest.
    """

    def __init__(self, builds, tests, history):
        self.lock = threading.Condition()
        self.builds, self.tests, self.history = builds, tests, history
        self.ready = [("build", name) for name in sorted({test["build"] for test in tests.values()})]
        self.open = len(self.ready) + len(tests)
        self.order = {name: index for index, name in enumerate(tests)}

    def weight(self, task):
        kind, name = task
        if kind == "run":
            known = self.history.get(f"run {name}")
            if known is None:
                return (0, float(self.builds[self.tests[name]["build"]]["size"]), -self.order[name])
            return (1, known, -self.order[name])
        # a run without a time of its own, such as a new test, counts as nothing, so that its
        # build keeps the place that its other runs give it
        runs = [self.history.get(f"run {test}", 0.0) for test, spec in self.tests.items()
                if spec["build"] == name]
        known = self.history.get(f"build {name}")
        if known is None:
            return (0, 2.0 * self.builds[name]["size"], 0)
        return (1, known + max(runs, default=0.0), 0)

    def take(self):
        with self.lock:
            while not self.ready and self.open:
                self.lock.wait()
            if not self.ready:
                return None
            task = max(self.ready, key=self.weight)
            self.ready.remove(task)
            return task

    def done(self, follow=(), dropped=0):
        with self.lock:
            self.open -= 1 + dropped
            self.ready.extend(follow)
            self.lock.notify_all()


def read_times(path):
    times = {}
    for number, fields in read_table(path, 3):
        try:
            times[f"{fields[0]} {fields[1]}"] = float(fields[2])
        except ValueError:
            sys.exit(f"{path}:{number}: CPU seconds expected, not {fields[2]!r}")
    return times


def write_times(path, history, builds, tests):
    names = [f"build {name}" for name in builds] + [f"run {name}" for name in tests]
    # a build folder that ran only some tests updates only their rows
    known = {**(read_times(path) if os.path.isfile(path) else {}), **history}
    missing = [name for name in names if name not in known]
    if missing:
        print(f"no times for {', '.join(missing)}")
    with open(path, "w") as handle:
        handle.write("# CPU seconds of the builds and runs of make test, the weights of the "
                     "test runner's\n# schedule in a build folder without times of its own. "
                     "Written by scripts/run_tests.py\n# --save-times from the times of a "
                     "build folder, which replace the rows they name.\n")
        for name in names:
            if name in known:
                kind, test = name.split(" ", 1)
                handle.write(f"{kind:6} {test:34} {known[name]:7.0f}\n")


def longest(times, kind, count=5):
    ranked = sorted(((cpu, key.split(" ", 1)[1]) for key, (_, cpu) in times.items()
                     if key.startswith(kind + " ")), reverse=True)[:count]
    return f"longest {kind}s (CPU s): " + ", ".join(f"{name} {cpu:.0f}" for cpu, name in ranked)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "sim"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600, help="wall clock per run, s")
    parser.add_argument("--build-timeout", type=float, default=3600,
                        help="wall clock per build, s")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "list.txt"))
    parser.add_argument("--builds", default=os.path.join(ROOT, "dv", "tests", "builds.txt"))
    parser.add_argument("--times", default=os.path.join(ROOT, "dv", "tests", "times.txt"),
                        help="CPU seconds of each build and run, for the schedule")
    parser.add_argument("--save-times", action="store_true",
                        help="write the times of the last run in the build folder to --times")
    parser.add_argument("--cache-dir", help="ccache folder (default: ccache in the build folder)")
    parser.add_argument("--only", action="append", default=[], metavar="TEST")
    parser.add_argument("--no-coverage", dest="coverage", action="store_false",
                        help="build without coverage instrumentation")
    parser.add_argument("--compile-apart", action="store_true",
                        help="compile the C++ model after Verilator has ended, to save memory")
    args = parser.parse_args()
    # a zero would start no timer at all
    if args.timeout <= 0 or args.build_timeout <= 0:
        sys.exit("time-outs must be above zero")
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

    os.makedirs(build_dir, exist_ok=True)
    times_path = os.path.join(build_dir, "times.json")
    history = {}
    if os.path.isfile(times_path):
        with open(times_path) as handle:
            history = json.load(handle)
    if args.save_times:
        write_times(args.times, history, builds, tests)
        return
    weights = read_times(args.times) if os.path.isfile(args.times) else {}
    scheduler = Scheduler(builds, selected, {**weights, **history})
    cache = compiler_cache(os.path.abspath(args.cache_dir or os.path.join(build_dir, "ccache")))
    tokens = Tokens(jobs)
    results, times, broken, crashed, output = {}, {}, {}, set(), threading.Lock()
    started = time.monotonic()

    def report(line):
        with output:
            print(line, flush=True)

    # The scheduler hears of every task, even one whose error report fails, because the other
    # workers wait for it and would otherwise wait forever.
    def worker():
        while (task := scheduler.take()) is not None:
            follow, dropped = (), 0
            try:
                token = tokens.take()
                try:
                    follow, dropped = perform(*task)
                finally:
                    tokens.give(token)
            except BaseException as error:
                kind, name = task
                names = [test for test, spec in selected.items()
                         if spec["build"] == name] if kind == "build" else [name]
                follow, dropped = (), len(names) if kind == "build" else 0
                crashed.add(f"{kind} {name}")
                reason = f"runner error in {kind} {name}, {type(error).__name__}: {error}"
                for test in names:
                    results[test] = reason
                lines = traceback.format_exc().splitlines()
                report("\n".join([f"FAIL  {test}: {reason}" for test in names] +
                                 [f"    {line}" for line in lines]))
            finally:
                scheduler.done(follow, dropped)

    def perform(kind, name):
        if kind == "build":
            reason, wall, cpu = build(name, builds[name], build_dir, tokens, args.coverage, cache,
                                      args.build_timeout, args.compile_apart)
            times[f"build {name}"] = (wall, cpu)
            ours = [test for test, spec in selected.items() if spec["build"] == name]
            if reason is None:
                report(f"{'built':12} {name} ({wall:.0f} s, {cpu:.0f} s CPU)")
                return [("run", test) for test in ours], 0
            broken[name] = reason
            report(f"BUILD FAILED {name}: {reason} ({wall:.0f} s, {cpu:.0f} s CPU)"
                   + tail(os.path.join(build_dir, name, "build.log")))
            for test in ours:
                results[test] = f"build {name} failed, {reason}"
                report(f"FAIL  {test}: {results[test]}")
            return (), len(ours)
        test = selected[name]
        results[name], wall, cpu = run(name, test, build_dir, args.timeout)
        times[f"run {name}"] = (wall, cpu)
        tag = " [known issue]" if test["status"] == "known-issue" else ""
        if results[name] is None:
            report(f"PASS  {name}{tag} ({wall:.1f} s)")
        else:
            report(f"FAIL  {name}{tag}: {results[name]}"
                   + tail(os.path.join(build_dir, "run", name, "test.log")))
        return (), 0

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    elapsed = time.monotonic() - started
    for name in selected:
        if name not in results:
            results[name] = "never run, the runner's workers ended"
            crashed.add(f"run {name}")

    # a build that found its objects in the cache keeps the time of its last full build
    for key, (_, cpu) in times.items():
        history[key] = max(cpu, history.get(key, 0.0)) if key.startswith("build ") else cpu
    with open(times_path, "w") as handle:
        json.dump(history, handle, indent=1, sort_keys=True)
    # results of earlier runs stay for the tests not run now
    results_path = os.path.join(build_dir, "results.tsv")
    rows = {}
    if os.path.isfile(results_path):
        with open(results_path) as handle:
            next(handle)
            rows = {line.split("\t", 1)[0]: line for line in handle}
    for name, test in selected.items():
        rows[name] = (f"{name}\t{test['build']}\t{test['status']}\t"
                      f"{'pass' if results[name] is None else 'fail'}\n")
    with open(results_path, "w") as handle:
        handle.write("test\tbuild\tstatus\tresult\n")
        handle.writelines(rows[name] for name in [*tests, *sorted(set(rows) - set(tests))]
                          if name in rows)

    build_cpu = sum(cpu for key, (_, cpu) in times.items() if key.startswith("build "))
    run_cpu = sum(cpu for key, (_, cpu) in times.items() if key.startswith("run "))
    print(f"time: {elapsed:.0f} s wall on {jobs} jobs, CPU {build_cpu:.0f} s in builds and "
          f"{run_cpu:.0f} s in runs")
    with open(os.path.join(build_dir, "longest.txt"), "w") as handle:
        for kind in ("build", "run"):
            handle.write(longest(times, kind) + "\n")
            print(longest(times, kind))
    required = [name for name, test in selected.items() if test["status"] == "must-pass"]
    known = [name for name, test in selected.items() if test["status"] == "known-issue"]
    failed = [name for name in required if results[name] is not None]
    known_failing = [name for name in known if results[name] is not None]
    summary = f"{len(required) - len(failed)} passed, {len(failed)} failed"
    with open(os.path.join(build_dir, "summary.txt"), "w") as handle:
        handle.write(summary + "\n")
    for name, reason in sorted(broken.items()):
        print(f"build {name} failed: {reason}")
    print(f"known issues: {len(known)} run, {len(known_failing)} failing")
    if crashed:
        print(f"runner errors in {', '.join(sorted(crashed))}")
    print(summary)
    if failed or crashed or (args.only and known_failing):
        sys.exit(1)


if __name__ == "__main__":
    main()
