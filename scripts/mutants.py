#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from a fixed random source, half of them control
logic, gives each the first operator of a fixed list that applies, and
appends the rows to the table. Rows are never redrawn.
run:  applies each row of the table to a copy of the tree and runs its test
through scripts/run_tests.py, from dv/tests/tests.txt or
dv/tests/tests_full.txt. A test failure (check, assertion or cycle
watchdog) kills the mutant. A build error, a wall-clock time-out, a line that
is not found or a test that fails without the mutant does not.

A row's line is found by its old text in its file, as written or else with
runs of white space taken as one space. Where that text occurs more than once,
the row's last column holds the nearest line above it that occurs once, and
the row's line is the first one with the old text after it. A row whose text
is not found exactly once fails. A row whose test is "waived" is not run; its
reason is given in doc/verification.rst. A row whose test is "eqy:CONFIG" is
not simulated: eqy compares the tree (gold) with the mutated copy (gate), and
the row passes only when eqy proves every partition.
"""
import argparse
import os
import queue
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNIT_DIRS = ["rtl/fe", "rtl/be"]
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\tafter\n"
FIELDS = 9
WAIVED = "waived"
EQY = "eqy:"
EQY_TIMEOUT = 1800
# verdicts that count as passed and as neither passed nor failed
PASSED = ("KILLED", "EQUIVALENT")
UNCOUNTED = ("WAIVED", "KNOWN")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")
RESULT_HEADER = "id\tunit\tfile\tline\tclass\ttest\tverdict\tseconds\tdetail\n"
# a row's test may come from either list, so one that moved to make test-full still runs
TEST_LISTS = [os.path.join("dv", "tests", name) for name in ("tests.txt", "tests_full.txt")]

# operators, tried in order starting at a row-dependent offset
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \(", "if (!"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|count|full|empty|abort|grant|busy|quiet|"
    r"pending|credit|last|first|_en\b|enable|stall|hit|free|owner")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|input\b|output\b|inout\b|wire\b|reg\b|integer\b|"
    r"localparam\b|parameter\b|module\b|endmodule\b|end\b|endcase\b|"
    r"begin\b|else\s*begin\s*$|default\b|genvar\b|generate\b|endgenerate\b|"
    r"assert\b|for\b|\)|\.)")
# reset conditions and generate blocks make mutants that are trivially killed or do not build
SKIP_ANYWHERE = re.compile(r"\brst_n\b|\bbegin\s*:")


def unit_of(path):
    name = os.path.basename(path)
    match = re.match(r"chd_([a-z]+)", name)
    return match.group(1) if match else name


def code_of(text):
    return text.split("//", 1)[0]


def candidates():
    rows = []
    for unit_dir in UNIT_DIRS:
        for name in sorted(os.listdir(os.path.join(ROOT, unit_dir))):
            if not name.endswith(".v") or name in ("chd_fe.v", "chd_be.v"):
                continue
            rel = os.path.join(unit_dir, name)
            with open(os.path.join(ROOT, rel)) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    if not text.strip() or SKIP.match(text) or SKIP_ANYWHERE.search(code_of(text)):
                        continue
                    if not any(re.search(op, code_of(text)) for op, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL_WORDS.search(code_of(text)) else "data"
                    rows.append((rel, number, kind, text))
    return rows


def shuffled(items, seed, count):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((seed * 4096).encode()[:1 << 20])
    try:
        lines = "\n".join(str(i) for i in range(len(items))) + "\n"
        out = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                             input=lines, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source.name)
    return [items[int(i)] for i in out.split()]


def mutate(text, offset):
    code, comment = code_of(text), text[len(code_of(text)):]
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(offset + step) % len(OPERATORS)]
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + comment
    return None


def read_table(path):
    if not os.path.exists(path):
        return []
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("id\t"):
                continue
            row = line.rstrip("\n").split("\t")
            # tables written before the anchor column have 8 fields
            rows.append(row + ["-"] * (FIELDS - len(row)) if len(row) == FIELDS - 1 else row)
    return rows


def squeeze(text):
    return " ".join(text.split())


def locate(lines, row):
    """Index of the row's line in lines, or None and the reason. The text is
    compared as written first, and then with runs of white space as one space,
    so that a line that was only realigned is still found."""
    old, anchor = row[5], row[8]
    problem = ""
    for same in (lambda a, b: a.strip() == b, lambda a, b: squeeze(a) == squeeze(b)):
        found = [index for index, text in enumerate(lines) if same(text, old)]
        if anchor == "-":
            if len(found) == 1:
                return found[0], ""
            problem = problem or "old text found %d times in %s" % (len(found), row[2])
            continue
        anchors = [index for index, text in enumerate(lines) if same(text, anchor)]
        if len(anchors) != 1:
            problem = problem or "anchor line found %d times in %s" % (len(anchors), row[2])
            continue
        after = [index for index in found if index > anchors[0]]
        if after:
            return after[0], ""
        problem = problem or "old text not found after its anchor line in %s" % row[2]
    return None, problem


def anchor_of(lines, number):
    """Nearest line above line index number that occurs once in the file, or
    "-" when the line itself occurs once."""
    text = lines[number].strip()
    if sum(1 for line in lines if line.strip() == text) == 1:
        return "-"
    counts = {}
    for line in lines:
        counts[line.strip()] = counts.get(line.strip(), 0) + 1
    for index in range(number - 1, -1, -1):
        candidate = lines[index].strip()
        if candidate and counts[candidate] == 1:
            return candidate
    return "-"


def draw(args):
    rows = read_table(args.table)
    taken = {(row[2], row[5]) for row in rows}
    pool = [c for c in candidates() if (c[0], c[3].strip()) not in taken]
    tests = dict(pair.split("=", 1) for pair in args.test)
    # the kinds are drawn so that the table ends half control, half data
    control = sum(1 for row in rows if row[4] == "control")
    wanted = {"control": min(args.count, max(0, (len(rows) + args.count + 1) // 2 - control))}
    wanted["data"] = args.count - wanted["control"]
    picked = []
    for kind in ("control", "data"):
        group = [c for c in pool if c[2] == kind]
        picked += shuffled(group, args.seed + kind, wanted[kind])
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    new_table = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_table:
            handle.write(HEADER)
        # ids of rows that left the table are not given again
        first = max([int(row[0]) for row in rows if row[0].isdigit()] + [0]) + 1
        for index, (rel, number, kind, text) in enumerate(picked, first):
            unit = unit_of(rel)
            mutated = mutate(text, index)
            with open(os.path.join(ROOT, rel)) as source:
                anchor = anchor_of(source.read().split("\n"), number - 1)
            handle.write("\t".join([str(index), unit, rel, str(number), kind, text.strip(),
                                    mutated.strip(), tests.get(unit, "-"), anchor]) + "\n")
    print(f"{len(picked)} rows added to {os.path.relpath(args.table, ROOT)}")


def verdict_of(output, test):
    """Verdict of one run_tests.py run of one test, from its report lines."""
    match = re.search(r"^(PASS|FAIL|KNOWN)\s+%s \((.*)\)\s*$" % re.escape(test), output, re.M)
    if not match:
        lines = [line for line in output.splitlines() if line.strip()]
        return "ERROR", lines[-1] if lines else "no output from run_tests.py"
    state, detail = match.groups()
    if state == "PASS":
        return "SURVIVED", detail
    build = re.search(r"^NOBUILD \S+ \((.*)\)\s*$", output, re.M)
    if build:
        return ("TIMEOUT" if "timed out" in build.group(1) else "NOBUILD"), build.group(1)
    if "is not in benches.txt" in detail:
        return "ERROR", detail
    if detail.startswith("timed out"):
        return "TIMEOUT", detail
    return "KILLED", detail


def prove(slot, config, log_path, cores, timeout):
    """Verdict of eqy on config, run in a folder where gold is the tree and
    gate is the slot's mutated copy."""
    if not shutil.which("eqy"):
        return "ERROR", "eqy not found", 0.0
    if not os.path.exists(os.path.join(ROOT, config)):
        return "ERROR", "%s is missing" % config, 0.0
    folder = os.path.join(slot, "eqy")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    os.symlink(ROOT, os.path.join(folder, "gold"))
    os.symlink(os.path.join(slot, "src"), os.path.join(folder, "gate"))
    # timeout kills the whole process group, so no yosys or solver outlives eqy
    command = ["timeout", "-k", "30", str(timeout), "eqy", "-j", cores, "-d", "work",
               os.path.join(ROOT, config)]
    with open(log_path, "w") as log:
        status, cpu = run_tests.run_timed(command, timeout + 60, cwd=folder, stdout=log,
                                          stderr=subprocess.STDOUT)
    log_name = os.path.relpath(log_path, ROOT)
    if status in (None, 124, 137):
        return "TIMEOUT", "eqy ran past %d s, log %s" % (timeout, log_name), cpu
    work = os.path.join(folder, "work")
    try:
        with open(os.path.join(work, "partition.list")) as handle:
            partitions = sum(1 for line in handle if line.strip())
        with open(os.path.join(work, "summary_targets.list")) as handle:
            targets = handle.read().split()
        proved = 0
        for target in targets:
            with open(os.path.join(work, target)) as handle:
                proved += handle.read().split()[:1] == ["PASS"]
    except OSError:
        return "ERROR", "eqy exited with %s and left no partition results, log %s" % (status, log_name), cpu
    if status == 0 and os.path.exists(os.path.join(work, "PASS")) and 0 < partitions == len(targets) == proved:
        return "EQUIVALENT", "proved equivalent by eqy, all %d partitions, %.0f s cpu, log %s" % (
            partitions, cpu, log_name), cpu
    return "UNPROVED", "eqy proved %d of %d partitions (exit %s), log %s" % (
        proved, partitions, status, log_name), cpu


def read_baseline(path):
    """Test states from a results file of scripts/run_tests.py."""
    states = {}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 2 and fields[0] != "test":
                states[fields[0]] = fields[1]
    return states


class Slots:
    """Copies of the tree, one per parallel run. A copy keeps its build folder
    between runs, and builds where the test run built in the tree, so the
    compiler cache of the test run serves the files a mutant leaves alone."""

    def __init__(self, build_dir, count):
        self.free = queue.Queue()
        self.ready = set()
        for index in range(count):
            self.free.put(os.path.join(build_dir, "slot%d" % index))

    def take(self):
        slot = self.free.get()
        if slot not in self.ready:
            source = os.path.join(slot, "src")
            for name in os.listdir(source) if os.path.isdir(source) else []:
                if name != "build":
                    path = os.path.join(source, name)
                    shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
            shutil.copytree(ROOT, source, ignore=shutil.ignore_patterns("build", ".git"),
                            dirs_exist_ok=True)
            self.ready.add(slot)
        return slot


def bench_weights(rows):
    """Size of the design behind each row's test, to start the largest first."""
    benches = run_tests.read_benches()
    bench_of = {test["name"]: test["bench"] for path in TEST_LISTS
                for test in run_tests.read_tests(os.path.join(ROOT, path))}
    weights = {}
    for row in rows:
        bench = benches.get(bench_of.get(row[7], ""))
        weights[row[7]] = run_tests.list_weight(os.path.join(ROOT, bench["file_list"])) if bench else 0
        if row[7].startswith(EQY):
            weights[row[7]] = float("inf")
    return weights


def run(args):
    rows = [row for row in read_table(args.table)
            if (not args.unit or row[1] in args.unit) and (not args.row or row[0] in args.row)]
    if any(len(row) != FIELDS for row in rows):
        print("mutants: %s has rows without %d fields" % (os.path.relpath(args.table, ROOT), FIELDS))
        print("0 passed, 1 failed")
        return 2
    if not rows:
        print("no mutants selected")
        print("0 passed, 0 failed")
        return 1
    if args.test:
        rows = [row[:7] + [args.test, row[8]] for row in rows]
    build_dir = os.path.abspath(args.build_dir)
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)
    environment = dict(os.environ)
    environment["CCACHE_DIR"] = os.path.abspath(args.ccache_dir or os.path.join(build_dir, "ccache"))
    # a copy builds where the test run that filled the cache built, relative to
    # its tree, so the compiler sees the same relative paths
    tests_dir = os.path.relpath(os.path.dirname(environment["CCACHE_DIR"]), ROOT)
    if tests_dir.startswith(".."):
        tests_dir = os.path.join("build", "tests")
    print_lock = threading.Lock()
    outcomes = {}
    cpu_seconds = [0.0]

    def report(row, outcome):
        outcomes[row[0]] = outcome
        with print_lock:
            print("%-8s %s %s %s:%s %s (%s, %.0f s)" % (outcome[0], row[0], row[1], row[2], row[3],
                                                         row[7], outcome[1], outcome[2]), flush=True)

    # every row's line is found in the tree first, so a stale row fails at once
    runnable = []
    for row in rows:
        path = os.path.join(ROOT, row[2])
        if not os.path.exists(path):
            report(row, ("LOST", "%s no longer exists" % row[2], 0.0))
            continue
        with open(path) as handle:
            index, problem = locate(handle.read().split("\n"), row)
        if index is None:
            report(row, ("LOST", problem, 0.0))
        elif row[7] == WAIVED:
            report(row, ("WAIVED", "reason in doc/verification.rst", 0.0))
        else:
            if index + 1 != int(row[3]):
                with print_lock:
                    print("note: row %s is now at %s:%d" % (row[0], row[2], index + 1), flush=True)
            runnable.append(row)

    count = max(1, min(max(1, len(runnable)), args.jobs // 2))
    slots = Slots(build_dir, count)
    cores = str(max(1, args.jobs // count))

    def attempt(name, test, row=None):
        slot = slots.take()
        start = time.time()
        path = original = None
        try:
            if row:
                path = os.path.join(slot, "src", row[2])
                with open(path) as handle:
                    original = handle.read()
                lines = original.split("\n")
                index, problem = locate(lines, row)
                if index is None:
                    return "LOST", problem, 0.0
                line = lines[index]
                if row[5] in line:
                    lines[index] = line.replace(row[5], row[6], 1)
                else:
                    lines[index] = line[:len(line) - len(line.lstrip())] + squeeze(row[6])
                with open(path, "w") as handle:
                    handle.write("\n".join(lines))
            if test.startswith(EQY):
                verdict, detail, cpu = prove(slot, test[len(EQY):], os.path.join(log_dir, name + ".log"),
                                             cores, args.timeout or EQY_TIMEOUT)
                with print_lock:
                    cpu_seconds[0] += cpu
                return verdict, detail, time.time() - start
            command = [sys.executable, os.path.join(slot, "src", "scripts", "run_tests.py"),
                       "--build-dir", os.path.join(slot, "src", tests_dir), "--jobs", cores,
                       "--test", test, "--known-issues", os.devnull]
            for tests_list in TEST_LISTS:
                command += ["--tests-file", os.path.join(slot, "src", tests_list)]
            if args.timeout:
                command += ["--timeout", str(args.timeout)]
            log_path = os.path.join(log_dir, name + ".log")
            with open(log_path, "w") as log:
                _, cpu = run_tests.run_timed(command, 24 * 3600, cwd=os.path.join(slot, "src"),
                                             env=environment, stdout=log, stderr=subprocess.STDOUT)
            with open(log_path) as log:
                output = log.read()
            verdict, detail = verdict_of(output, test)
            with open(log_path, "a") as log:
                # logs inside the slot are overwritten by its next run, so their tails are kept
                for extra in re.findall(r"(?:log|see) (\S+\.log)", output):
                    extra = os.path.normpath(os.path.join(slot, "src", extra))
                    if os.path.exists(extra):
                        with open(extra, errors="replace") as handle:
                            log.write("\n==> %s\n%s" % (extra, "".join(handle.readlines()[-60:])))
            detail = re.sub(r"(, )?(log|see) \S+", "", detail)
            with print_lock:
                cpu_seconds[0] += cpu
            return verdict, "%s, %.0f s cpu in all, log %s" % (detail, cpu, os.path.relpath(log_path, ROOT)), \
                time.time() - start
        finally:
            if original is not None:
                with open(path, "w") as handle:
                    handle.write(original)
            slots.free.put(slot)

    # each test must pass unmutated, so a failure can be credited to the mutant;
    # the states of a test run already made can stand in for this
    tests = sorted({row[7] for row in runnable if not row[7].startswith(EQY)})
    baseline = {}
    known = read_baseline(args.baseline_from) if args.baseline_from else {}
    for test in tests:
        if test in known:
            passed = known[test] in ("pass", "xpass")
            baseline[test] = ("SURVIVED" if passed else "FAIL", "%s in %s" % (known[test], args.baseline_from), 0.0)
    missing = [test for test in tests if test not in baseline]
    if args.no_baseline:
        missing = []
    with ThreadPoolExecutor(max_workers=count) as pool:
        for test, outcome in zip(missing, pool.map(lambda t: attempt("baseline_" + t, t), missing)):
            baseline[test] = outcome
    for test in tests:
        if test in baseline:
            with print_lock:
                print("%-8s baseline %s (%s)" % ("PASS" if baseline[test][0] == "SURVIVED" else "FAIL",
                                                 test, baseline[test][1]), flush=True)

    # a survivor named "mutant:ID" in the known-issues list counts as neither
    listed = set()
    with open(KNOWN_ISSUES) as handle:
        for line in handle:
            match = re.match(r"mutant:(\S+)\s", line)
            if match:
                listed.add(match.group(1))

    def one(row):
        before = baseline.get(row[7])
        if before and before[0] != "SURVIVED":
            outcome = ("BASELINE", "test fails without the mutant: " + before[1], 0.0)
        else:
            outcome = attempt("m" + row[0], row[7], row)
            if outcome[0] == "SURVIVED" and row[0] in listed:
                outcome = ("KNOWN", "listed in dv/known_issues.txt; " + outcome[1], outcome[2])
        report(row, outcome)

    weights = bench_weights(runnable)
    ordered = sorted(runnable, key=lambda row: (-weights[row[7]], row[7], int(row[0]) if row[0].isdigit() else 0))
    with ThreadPoolExecutor(max_workers=count) as pool:
        list(pool.map(one, ordered))

    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write(RESULT_HEADER)
        for row in rows:
            verdict, detail, seconds = outcomes[row[0]]
            handle.write("\t".join(row[:5] + [row[7], verdict, "%.0f" % seconds, detail]) + "\n")
    tally = {}
    for outcome in outcomes.values():
        tally[outcome[0]] = tally.get(outcome[0], 0) + 1
    passed = sum(n for verdict, n in tally.items() if verdict in PASSED)
    waived = sum(n for verdict, n in tally.items() if verdict in UNCOUNTED)
    failed = len(rows) - passed - waived
    print("results in %s: %s" % (os.path.relpath(os.path.join(build_dir, "results.tsv"), ROOT),
                                 ", ".join("%d %s" % (n, v.lower()) for v, n in sorted(tally.items()))))
    print("builds and runs took %.0f s of processor time" % cpu_seconds[0])
    if waived:
        print("%d waived or known, reasons in doc/verification.rst and dv/known_issues.txt" % waived)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--table", default=TABLE)
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="chinde-tbr")
    d.add_argument("--test", action="append", default=[], help="unit=test")
    r = sub.add_parser("run")
    r.add_argument("--table", default=TABLE)
    r.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--unit", action="append", default=[], help="run only this unit (repeatable)")
    r.add_argument("--row", action="append", default=[], help="run only this row id (repeatable)")
    r.add_argument("--test", help="run the selected rows against this test instead of their own")
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                   help="cores; mutants run two cores each")
    r.add_argument("--timeout", type=int, help="seconds per test instead of the runner's")
    r.add_argument("--no-baseline", action="store_true",
                   help="do not run each test unmutated first")
    r.add_argument("--baseline-from", help="take each test's unmutated state from this "
                   "results file of scripts/run_tests.py instead of running it")
    r.add_argument("--ccache-dir", help="compiler cache, such as the one of the test run")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
