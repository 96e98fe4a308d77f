#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, run them against their tests and prove
equivalent ones with eqy or SymbiYosys."""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

import run_tests as runner

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test", "status", "reason")
STATUSES = ("pending", "must-kill", "waived", "equivalent")
WAIVER_LIMIT = 2
COPIED = ("rtl", "dv", "scripts")
PROOF_RESULTS = {"PASS": "proved", "FAIL": "failed", "UNKNOWN": "undecided", "TIMEOUT": "time-out",
                 "ERROR": "error"}

# fault operators, tried in this order from a per-line rotation
OPERATORS = (
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<\-=])<(?![<=])", "<="),
    ("le-to-lt", r"(?<![<>=!])<=", "<"),
    ("gt-to-ge", r"(?<![>\-=|])>(?![>=])", ">="),
    ("ge-to-gt", r"(?<![>=!<])>=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+=:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-=>:])", "+"),
    ("true-to-false", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("false-to-true", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("drop-not", r"!(?!=)|(?<!\^)~(?![\^&|])", ""),
    ("drop-negate", r"(?<![-])-(?![-=>:])", ""),
    ("bit-and-to-or", r"(?<!&)&(?!&)", "|"),
    ("bit-or-to-and", r"(?<!\|)\|(?!\||->|=>)", "&"),
    ("xor-to-xnor", r"(?<!~)\^(?!~)", "~^"),
    ("constant-off-by-one", None, None),
)
SIZED = re.compile(r"(?<![\w'$.])(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)(?![\w'])")
PLAIN = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
BASES = {"b": 2, "d": 10, "h": 16}

# identifier parts that mark a line as control logic, whole or within a part
CONTROL_PARTS = {"en", "we", "ce", "re", "sel", "ptr", "req", "ack", "rst", "go", "arm", "next"}
CONTROL_WORDS = (
    "valid", "ready", "state", "count", "pointer", "enable", "select", "push", "pop", "full",
    "empty", "accept", "stall", "busy", "start", "done", "first", "last", "request", "grant",
    "credit", "flush", "pending", "phase", "idle", "handshake", "active", "claim",
)
KEYWORDS = {
    "if", "else", "case", "casez", "unique", "priority", "begin", "end", "default", "assign",
    "posedge", "negedge", "or", "and", "not", "inside", "endcase", "return",
}
DECLARATION = re.compile(
    r"^(logic|bit|int|integer|longint|shortint|byte|reg|wire|var|automatic|static|typedef"
    r"|localparam|parameter|genvar|for|while|repeat|foreach)\b")
SYSTEM_TASK = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop|sformatf)\b")
ALWAYS = re.compile(r"\b(always_ff|always_comb|always_latch|always)\b")


def strip_code(line, in_comment):
    """Return the line with comments and string contents blanked, keeping columns."""
    out, index = [], 0
    while index < len(line):
        if in_comment:
            close = line.find("*/", index)
            if close < 0:
                out.append(" " * (len(line) - index))
                return "".join(out), True
            out.append(" " * (close + 2 - index))
            index, in_comment = close + 2, False
        elif line.startswith("//", index):
            out.append(" " * (len(line) - index))
            break
        elif line.startswith("/*", index):
            out.append("  ")
            index, in_comment = index + 2, True
        elif line[index] == '"':
            close = line.find('"', index + 1)
            close = len(line) - 1 if close < 0 else close
            out.append('"' + " " * (close - index - 1) + '"')
            index = close + 1
        else:
            out.append(line[index])
            index += 1
    return "".join(out), in_comment


def mask_ranges(code):
    """Blank part selects and replication counts, where a changed number changes a width."""
    chars = list(code)
    stack = []
    for index, char in enumerate(code):
        if char == "[":
            stack.append(index)
        elif char == "]" and stack:
            start = stack.pop()
            if ":" in code[start:index]:
                chars[start:index + 1] = " " * (index + 1 - start)
    masked = "".join(chars)
    return re.sub(r"\d+(?=\s*\{)", lambda match: " " * len(match.group()), masked)


def nonblocking_index(code):
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif code.startswith("<=", index) and depth == 0 and code[index - 1:index] not in "<>=!":
            return index
    return None


def off_by_one(code):
    """Move a number by one, upwards after a minus so that an index such as N-1 stays in range."""
    def step(match, value):
        return value + 1 if value == 0 or code[:match.start()].rstrip().endswith("-") else value - 1

    sites = []
    for match in SIZED.finditer(code):
        size, signed, base, digits = match.groups()
        digits = digits.replace("_", "")
        radix = BASES[base.lower()]
        try:
            value = int(digits, radix)
        except ValueError:
            continue
        new = step(match, value)
        if new >= 1 << int(size):
            continue
        text = {2: f"{new:0{len(digits)}b}", 10: str(new), 16: f"{new:0{len(digits)}x}"}[radix]
        sites.append((match.start(), match.end(), f"{size}'{signed}{base}{text}"))
    for match in PLAIN.finditer(code):
        value = int(match.group(1))
        sites.append((match.start(), match.end(), str(step(match, value))))
    return sorted(sites)


def sites_for(operator, code, skip_nonblocking):
    name, pattern, replacement = operator
    if pattern is None:
        return off_by_one(code)
    skip = nonblocking_index(code) if skip_nonblocking else None
    sites = []
    for match in re.finditer(pattern, code):
        before = code[:match.start()].rstrip()[-1:]
        binary = not before or before.isalnum() or before in "_)]}'"
        if name == "le-to-lt" and match.start() == skip:
            continue
        if name in ("plus-to-minus", "minus-to-plus") and not binary:
            continue
        if name == "drop-negate" and binary:
            continue
        sites.append((match.start(), match.end(), replacement))
    return sites


def classify(code):
    stripped = code.strip()
    if re.match(r"^(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case[zx]?)\b", stripped):
        return "control"
    if re.match(r"^[^=<>?;]*[^:]:\s*(begin\b.*)?$", stripped):
        return "control"
    if re.match(r"^([\w.\[\]]+)\s*<?=\s*\1\s*[+-]", stripped):
        return "control"
    for name in re.findall(r"[A-Za-z_][\w.]*", code):
        if name in KEYWORDS:
            continue
        parts = [part.lower() for part in re.split(r"[_.]", name) if part]
        if any(part in CONTROL_PARTS or any(word in part for word in CONTROL_WORDS)
               for part in parts):
            return "control"
    return "datapath"


def candidates(path):
    """Logic lines in always and assign blocks that at least one operator can change."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    found = []
    in_comment = False
    conditionals = []
    skip_block = None
    mode = None
    in_assertion = False
    depth = 0
    for number, line in enumerate(lines, 1):
        code, in_comment = strip_code(line, in_comment)
        stripped = code.strip()
        if not stripped:
            continue

        # preprocessor regions, where anything under SYNTHESIS is out
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            keyword, macro = directive.groups()
            if keyword in ("ifdef", "ifndef"):
                conditionals.append(macro == "SYNTHESIS")
            elif keyword == "endif" and conditionals:
                conditionals.pop()
            continue
        excluded = any(conditionals) or "\t" in line

        # functions, tasks, properties and assertions
        if skip_block:
            if re.search(rf"\bend{skip_block}\b", stripped):
                skip_block = None
            continue
        block = re.match(r"^(?:virtual\s+)?(function|task|property|sequence)\b", stripped)
        if block:
            skip_block = block.group(1)
            continue
        if in_assertion or re.search(r"\b(assert|assume|cover|restrict)\b", stripped):
            in_assertion = not stripped.endswith(";")
            continue

        # always and assign statements
        changeable = mode is not None
        if mode is None:
            if ALWAYS.search(stripped):
                kind = ALWAYS.search(stripped).group(1)
                begins = len(re.findall(r"\bbegin\b", stripped))
                mode = ("ff" if kind in ("always_ff", "always") else "comb",
                        "block" if begins else "statement")
                depth = begins - len(re.findall(r"\bend\b", stripped))
                continue
            if re.match(r"^assign\b", stripped):
                mode = ("assign", "statement")
                depth = 0
                changeable = True

        if changeable and not excluded and not DECLARATION.match(stripped) \
                and not SYSTEM_TASK.search(stripped):
            target = mask_ranges(re.sub(r"\bassign\b", "      ", code, count=1))
            skip_nonblocking = mode[0] == "ff"
            usable = [operator[0] for operator in OPERATORS
                      if sites_for(operator, target, skip_nonblocking)]
            if usable:
                found.append({"file": path, "line": number, "class": classify(target),
                              "operators": usable, "text": line, "code": target,
                              "skip_nonblocking": skip_nonblocking})

        if mode is not None:
            depth += len(re.findall(r"\b(begin|fork)\b", stripped))
            depth -= len(re.findall(r"\b(end|join|join_any|join_none)\b", stripped))
            if mode[1] == "block" and depth <= 0:
                mode = None
            elif mode[1] == "statement" and depth <= 0 and stripped.endswith(";"):
                mode = None
    return found


def seed_stream(seed, label, size=1 << 16):
    handle = tempfile.NamedTemporaryFile(prefix="mutants-seed-", delete=False)
    block = 0
    while handle.tell() < size:
        handle.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
        block += 1
    handle.close()
    return handle.name


def shuf(keys, count, seed, label):
    source = seed_stream(seed, label)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(keys) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.unlink(source)
    return result.stdout.split()


def mutate(candidate, seed):
    digest = hashlib.sha256(f"{seed}:{candidate['file']}:{candidate['line']}".encode()).digest()
    rotation = int.from_bytes(digest[:4], "big")
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(rotation + step) % len(OPERATORS)]
        sites = sites_for(operator, candidate["code"], candidate["skip_nonblocking"])
        if sites:
            start, end, replacement = sites[(rotation >> 8) % len(sites)]
            line = candidate["text"]
            return operator[0], line.strip(), (line[:start] + replacement + line[end:]).strip()
    raise RuntimeError(f"{candidate['file']}:{candidate['line']}: no operator applies")


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            if not line.strip() or fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
            row = dict(zip(COLUMNS, fields))
            if row["status"] not in STATUSES:
                sys.exit(f"{path}:{number}: status must be one of {', '.join(STATUSES)}")
            if row["status"] in ("waived", "equivalent") and row["reason"] in ("", "-"):
                sys.exit(f"{path}:{number}: {row['status']} rows need a reason")
            rows.append(row)
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > WAIVER_LIMIT:
        sys.exit(f"{path}: {len(waived)} waived rows, at most {WAIVER_LIMIT} are allowed")
    return rows


def draw(args):
    units = [unit for unit in args.units.split(",") if unit]
    tests = dict(item.split("=", 1) for item in args.test)
    rows = read_rows(args.table) if os.path.exists(args.table) else []
    # a row whose line has moved holds back every line that now reads as it did
    taken = set()
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = open(path).read().split("\n") if os.path.isfile(path) else []
        number = int(row["line"])
        still = number <= len(lines) and lines[number - 1].strip() == row["old"]
        taken.add((row["file"], row["line"] if still else row["old"]))

    pools = {"control": [], "datapath": []}
    lookup = {}
    for unit in units:
        path = unit if "/" in unit else os.path.join("rtl", unit)
        for candidate in candidates(path):
            key = f"{candidate['file']}:{candidate['line']}"
            if not {(candidate["file"], str(candidate["line"])),
                    (candidate["file"], candidate["text"].strip())} & taken:
                pools[candidate["class"]].append(key)
                lookup[key] = candidate

    if args.list:
        for key, candidate in lookup.items():
            print(f"{key:32} {candidate['class']:9} {','.join(candidate['operators']):40} "
                  f"{candidate['text'].strip()}")
        return

    wanted = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    for name, count in wanted.items():
        if len(pools[name]) < count:
            sys.exit(f"only {len(pools[name])} {name} lines left, {count} wanted")
    drawn = []
    for name, count in wanted.items():
        drawn += shuf(pools[name], count, args.seed, name)

    numbers = [int(row["id"][1:]) for row in rows]
    next_id = max(numbers, default=0) + 1
    new_table = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    with open(args.table, "a") as handle:
        if new_table:
            handle.write("\t".join(COLUMNS) + "\n")
        for key in drawn:
            candidate = lookup[key]
            operator, old, new = mutate(candidate, args.seed)
            stem = os.path.basename(candidate["file"]).removesuffix(".sv")
            test = tests.get(stem, stem.removeprefix("ptg_"))
            fields = (f"m{next_id:03d}", candidate["file"], str(candidate["line"]),
                      candidate["class"], operator, old, new, test, args.status, "-")
            handle.write("\t".join(fields) + "\n")
            print("\t".join(fields))
            next_id += 1


def execute(command, cwd, timeout, tokens):
    """Run a command in its own process group, so that a time-out ends all of it. The command
    joins the jobserver, holding one token that is taken for it here."""
    env = dict(os.environ, MAKEFLAGS=tokens.makeflags)
    token = tokens.take()
    try:
        return communicate(command, cwd, timeout, env, tokens.fds)
    finally:
        tokens.give(token)


def communicate(command, cwd, timeout, env, fds):
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               pass_fds=fds, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        end_tree(process.pid)
        output, _ = process.communicate()
        return None, output


def end_tree(leader):
    """End a process together with the groups of its children, each as the test runner ends a
    timed-out build, so that no make loses its jobserver tokens. The runner starts every build
    and run in a group of its own, which the runner's death alone would leave running."""
    # stopped first, so that it starts nothing while its children end
    children = []
    try:
        os.kill(leader, signal.SIGSTOP)
        for task in os.listdir(f"/proc/{leader}/task"):
            with open(f"/proc/{leader}/task/{task}/children") as handle:
                children += [int(pid) for pid in handle.read().split()]
    except (ProcessLookupError, FileNotFoundError):
        pass
    for group in children + [leader]:
        runner.end_group(group)


def listed_tests(work):
    names = set()
    with open(os.path.join(work, "dv", "tests", "list.txt")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                names.add(fields[0])
    return names


def run_tests(work, tests, timeout, tokens, cache, builds):
    """Run the named tests in a copy and return a result per test and the log."""
    results, log = {}, []
    listed = listed_tests(work)
    regression = [test for test in tests if test in listed]
    if regression:
        command = [sys.executable, os.path.join(work, "scripts", "run_tests.py"),
                   "--build-dir", os.path.join(builds, "sim"), "--jobs", "1",
                   "--timeout", str(timeout), "--cache-dir", cache]
        for test in regression:
            command += ["--only", test]
        status, output = execute(command, work, timeout, tokens)
        log.append(output)
        for test in regression:
            if status is None:
                results[test] = "time-out"
                continue
            match = re.search(rf"^(PASS|FAIL)  {re.escape(test)}(?: \[known issue\])?(.*)$",
                              output, re.M)
            if not match:
                results[test] = "error"
            elif match.group(1) == "PASS":
                results[test] = "pass"
            elif re.match(r": build \S+ failed", match.group(2)):
                results[test] = "not-built"
            elif "time-out after" in match.group(2):
                results[test] = "time-out"
            else:
                results[test] = "fail"
    for test in tests:
        if test not in regression:
            results[test] = "no-test"
    return results, "\n".join(log)


def copy_sources(work):
    shutil.rmtree(work, ignore_errors=True)
    for name in COPIED:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(work, name),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply_fault(row, work):
    """Put the row's fault into the copy in work, or return why it cannot be placed."""
    path = os.path.join(work, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line moved by edits elsewhere in the file is still the drawn line when it is unique
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {number} no longer reads as drawn"
        number = matches[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_mutant(row, build, timeout, tokens, cache, baseline):
    work = os.path.join(build, row["id"])
    copy_sources(work)
    tests = row["test"].split(",")
    broken = [test for test in tests if baseline.get(test) != "pass"]
    if broken:
        return "baseline-failed", ", ".join(f"{test} {baseline.get(test)}" for test in broken)

    gone = apply_fault(row, work)
    if gone:
        return "line-gone", gone

    results, log = run_tests(work, tests, timeout, tokens, cache, os.path.join(work, "build"))
    with open(os.path.join(work, "mutant.log"), "w") as handle:
        handle.write(log)
    failing = [test for test in tests if results[test] == "fail"]
    if failing:
        return "killed", ", ".join(failing)
    for outcome in ("not-built", "time-out", "no-test", "error"):
        hit = [test for test in tests if results[test] == outcome]
        if hit:
            return outcome, ", ".join(hit)
    return "survived", ", ".join(tests)


def test_weights():
    """CPU seconds of a test's build and run from the table of times, for a longest-first
    order."""
    builds = runner.read_builds(os.path.join(ROOT, "dv", "tests", "builds.txt"))
    tests = runner.read_tests(os.path.join(ROOT, "dv", "tests", "list.txt"), builds)
    path = os.path.join(ROOT, "dv", "tests", "times.txt")
    times = runner.read_times(path) if os.path.isfile(path) else {}

    def weight(test):
        if test not in tests:
            return 0.0
        return times.get(f"build {tests[test]['build']}", 0.0) + times.get(f"run {test}", 0.0)
    return weight


def select_rows(args, statuses):
    """Rows named by --ids, otherwise the rows of the given statuses."""
    if not os.path.isfile(args.table):
        sys.exit(f"{args.table}: no mutant table")
    rows = read_rows(args.table)
    if not args.ids:
        return rows, [row for row in rows if row["status"] in statuses]
    wanted = set(",".join(args.ids).split(","))
    unknown = wanted - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"unknown mutant ids: {', '.join(sorted(unknown))}")
    return rows, [row for row in rows if row["id"] in wanted]


def run(args):
    statuses = ("must-kill", "waived") + (("pending",) if args.all else ())
    rows, selected = select_rows(args, statuses)
    pending = sum(row["status"] == "pending" for row in rows) - sum(
        row["status"] == "pending" for row in selected)
    # equivalent rows have no test to fail, so they are proved by make mutants-equiv instead
    proved = [row["id"] for row in rows if row["status"] == "equivalent" and row not in selected]
    build = os.path.abspath(args.build_dir)
    os.makedirs(build, exist_ok=True)
    jobs = max(1, args.jobs)
    cache = os.path.abspath(args.cache_dir or os.path.join(build, "ccache"))
    runner.compiler_cache(cache)
    tokens = runner.Tokens(jobs)
    weight = test_weights()

    # unmutated baseline, one copy with a build directory per test, the longest first
    tests = sorted({test for row in selected for test in row["test"].split(",")},
                   key=lambda test: (-weight(test), test))
    baseline = {}
    if tests:
        work = os.path.join(build, "baseline")
        copy_sources(work)
        with ThreadPoolExecutor(min(jobs, len(tests))) as pool:
            futures = {test: pool.submit(run_tests, work, [test], args.timeout, tokens, cache,
                                         os.path.join(work, "build", test))
                       for test in tests}
        for test in sorted(tests):
            baseline[test] = futures[test].result()[0][test]
            print(f"baseline {test}: {baseline[test]}", flush=True)

    # The baseline builds come first, so that every mutant finds the objects of its unmutated
    # testbench in the cache and compiles only the files that the fault changed. They are built
    # as the test builds are, with coverage, so that these two share their objects as well.
    order = sorted(selected, key=lambda row: -sum(map(weight, row["test"].split(","))))
    with ThreadPoolExecutor(jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, build, args.timeout, tokens, cache,
                                          baseline) for row in order}
        outcomes = [(row, *futures[row["id"]].result()) for row in selected]

    print(f"{'id':6} {'status':10} {'file:line':28} {'operator':20} {'result':16} detail")
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("id\tfile\tline\toperator\ttest\tstatus\tresult\tdetail\n")
        for row, result, detail in outcomes:
            place = f"{os.path.basename(row['file'])}:{row['line']}"
            print(f"{row['id']:6} {row['status']:10} {place:28} {row['operator']:20} "
                  f"{result:16} {detail}")
            handle.write("\t".join((row["id"], row["file"], row["line"], row["operator"],
                                    row["test"], row["status"], result, detail)) + "\n")

    count = {name: sum(result == name for _, result, _ in outcomes)
             for name in ("killed", "survived", "not-built", "time-out", "line-gone",
                          "no-test", "error", "baseline-failed")}
    others = [f"{value} {name}" for name, value in count.items()
              if value and name not in ("killed", "survived", "not-built")]
    if others:
        print(f"not judged: {', '.join(others)}")
    if pending:
        print(f"{pending} pending rows not run, their units have not joined CI")
    if proved:
        print(f"{len(proved)} equivalent rows not run, proved by make mutants-equiv: "
              f"{', '.join(proved)}")
    print(f"mutants: {count['killed']} killed, {count['survived']} survived, "
          f"{count['not-built']} not built")
    if not selected and not pending and not proved:
        sys.exit("no mutant rows in the table")
    if any(row["status"] == "must-kill" and result != "killed" for row, result, _ in outcomes):
        sys.exit(1)


def prove_row(row, build, timeout, tokens):
    """Prove the row's fault equivalent, with the original sources in gold/ and a copy with the
    fault in gate/, by eqy or SymbiYosys, whichever configuration the row has."""
    folder = os.path.join(ROOT, "dv", "mutants", "equiv")
    configs = [name for name in (row["id"] + ".eqy", row["id"] + ".sby")
               if os.path.isfile(os.path.join(folder, name))]
    if len(configs) != 1:
        found = " and ".join(configs) if configs else f"no {row['id']}.eqy or {row['id']}.sby"
        return "no-proof", f"{found} in {os.path.relpath(folder, ROOT)}, one is needed"
    config = os.path.join(folder, configs[0])
    work = os.path.join(build, row["id"])
    copy_sources(os.path.join(work, "gold"))
    copy_sources(os.path.join(work, "gate"))
    gone = apply_fault(row, os.path.join(work, "gate"))
    if gone:
        return "line-gone", gone

    # eqy leaves a file named after its result in its folder, sby writes the result to status
    tool = "eqy" if config.endswith(".eqy") else "sby"
    command = [tool, "-f", "-d", tool, config] + (["-j", "1"] if tool == "eqy" else [])
    start = time.monotonic()
    status, output = execute(command, work, timeout, tokens)
    seconds = time.monotonic() - start
    log = os.path.join(work, f"{tool}.log")
    with open(log, "w") as handle:
        handle.write(output)
    if status is None:
        return "time-out", f"after {seconds:.0f} s, log {log}"
    found = []
    status_path = os.path.join(work, "sby", "status")
    if tool == "eqy":
        found = [name for name in PROOF_RESULTS if os.path.isfile(os.path.join(work, "eqy", name))]
    elif os.path.isfile(status_path):
        with open(status_path) as handle:
            found = handle.read().split()[:1]
    verdict = found[0] if len(found) == 1 and found[0] in PROOF_RESULTS else "ERROR"
    if status != 0 and verdict == "PASS":
        verdict = "ERROR"
    return PROOF_RESULTS[verdict], f"{tool}, {seconds:.0f} s, log {log}"


def equiv(args):
    _, selected = select_rows(args, ("equivalent",))
    if not selected:
        sys.exit("no equivalent rows in the table")
    build = os.path.abspath(args.build_dir)
    jobs = max(1, args.jobs)
    tokens = runner.Tokens(jobs)
    with ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(prove_row, row, build, args.timeout, tokens) for row in selected]
        outcomes = [(row, *future.result()) for row, future in zip(selected, futures)]
    for row, result, detail in outcomes:
        place = f"{os.path.basename(row['file'])}:{row['line']}"
        print(f"{row['id']:6} {row['status']:10} {place:28} {result:10} {detail}")
    passed = sum(result == "proved" for _, result, _ in outcomes)
    print(f"equivalence proofs: {passed} of {len(outcomes)} proved")
    if passed != len(outcomes):
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    drawing = commands.add_parser("draw", help="append newly drawn mutants to the table")
    drawing.add_argument("--units", required=True, help="RTL files, comma separated")
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--test", action="append", default=[], metavar="UNIT=TESTS",
                         help="tests for a unit given by its file name without .sv, comma "
                         "separated (default: the unit name without ptg_)")
    drawing.add_argument("--status", choices=STATUSES[:2], default="pending")
    drawing.add_argument("--list", action="store_true", help="print the candidate lines only")

    running = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    running.add_argument("--ids", action="append", default=[])
    running.add_argument("--all", action="store_true", help="include pending rows")
    running.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    running.add_argument("--timeout", type=float, default=1800, help="wall clock per mutant, s")
    running.add_argument("--build-dir", default=os.path.join(
        os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")), "mutants"))
    running.add_argument("--cache-dir", help="ccache folder, shared with the test builds "
                         "(default: ccache in the build folder)")

    proving = commands.add_parser("equiv", help="prove equivalent rows with eqy or SymbiYosys")
    proving.add_argument("--ids", action="append", default=[])
    proving.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    proving.add_argument("--timeout", type=float, default=3600, help="wall clock per row, s")
    proving.add_argument("--build-dir", default=os.path.join(
        os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")), "mutants-equiv"))

    args = parser.parse_args()
    args.table = os.path.abspath(args.table)
    {"draw": draw, "run": run, "equiv": equiv}[args.command](args)


if __name__ == "__main__":
    main()
