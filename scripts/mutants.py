#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from a fixed random source, half of them control
logic, gives each the first operator of a fixed list that applies, and
appends the rows to the table. Rows are never redrawn.
run:  applies each row of the table to a copy of the tree and runs its test
through scripts/run_tests.py. A test failure (check, assertion or cycle
watchdog) kills the mutant. A build error, a wall-clock time-out, a line that
is gone or a test that fails without the mutant does not.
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

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNIT_DIRS = ["rtl/fe", "rtl/be"]
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"
RESULT_HEADER = "id\tunit\tfile\tline\tclass\ttest\tverdict\tseconds\tdetail\n"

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
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("id\t")]


def draw(args):
    rows = read_table(args.table)
    taken = {(row[2], row[5]) for row in rows}
    pool = [c for c in candidates() if (c[0], c[3].strip()) not in taken]
    tests = dict(pair.split("=", 1) for pair in args.test)
    picked = []
    for kind in ("control", "data"):
        group = [c for c in pool if c[2] == kind]
        picked += shuffled(group, args.seed + kind, args.count // 2)
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    new_table = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_table:
            handle.write(HEADER)
        for index, (rel, number, kind, text) in enumerate(picked, len(rows) + 1):
            unit = unit_of(rel)
            mutated = mutate(text, index)
            handle.write("\t".join([str(index), unit, rel, str(number), kind, text.strip(),
                                    mutated.strip(), tests.get(unit, "-")]) + "\n")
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


class Slots:
    """Copies of the tree, one per parallel run, each with its own build folder.
    A copy keeps its path, so the compiler cache serves its unchanged files."""

    def __init__(self, build_dir, count):
        self.free = queue.Queue()
        self.ready = set()
        for index in range(count):
            self.free.put(os.path.join(build_dir, "slot%d" % index))

    def take(self):
        slot = self.free.get()
        if slot not in self.ready:
            shutil.rmtree(os.path.join(slot, "src"), ignore_errors=True)
            shutil.copytree(ROOT, os.path.join(slot, "src"),
                            ignore=shutil.ignore_patterns("build", ".git"))
            self.ready.add(slot)
        return slot


def run(args):
    rows = [row for row in read_table(args.table) if not args.unit or row[1] in args.unit]
    if len(rows) and any(len(row) != 8 for row in rows):
        print("mutants: %s has rows without 8 fields" % os.path.relpath(args.table, ROOT))
        return 2
    if not rows:
        print("no mutants selected")
        print("0 passed, 0 failed")
        return 1
    build_dir = os.path.abspath(args.build_dir)
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)
    count = max(1, min(len(rows), args.jobs // 2))
    slots = Slots(build_dir, count)
    cores = str(max(1, args.jobs // count))
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.join(build_dir, "ccache"))
    print_lock = threading.Lock()

    def attempt(name, test, row=None):
        slot = slots.take()
        start = time.time()
        path = original = None
        try:
            if row:
                path = os.path.join(slot, "src", row[2])
                if not os.path.exists(path):
                    return "GONE", "%s no longer exists" % row[2], 0.0
                with open(path) as handle:
                    original = handle.read()
                lines = original.split("\n")
                number = int(row[3]) - 1
                if not 0 <= number < len(lines) or lines[number].strip() != row[5]:
                    return "GONE", "line %s no longer reads as in the table" % row[3], 0.0
                lines[number] = lines[number].replace(row[5], row[6])
                with open(path, "w") as handle:
                    handle.write("\n".join(lines))
            command = [sys.executable, os.path.join(slot, "src", "scripts", "run_tests.py"),
                       "--build-dir", os.path.join(slot, "build"), "--jobs", cores,
                       "--test", test, "--known-issues", os.devnull]
            if args.timeout:
                command += ["--timeout", str(args.timeout)]
            result = subprocess.run(command, cwd=os.path.join(slot, "src"), env=environment,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            verdict, detail = verdict_of(result.stdout, test)
            log_path = os.path.join(log_dir, name + ".log")
            with open(log_path, "w") as log:
                log.write(result.stdout)
                # logs inside the slot are overwritten by its next run, so their tails are kept
                for extra in re.findall(r"(?:log|see) (\S+\.log)", result.stdout):
                    extra = os.path.normpath(os.path.join(slot, "src", extra))
                    if os.path.exists(extra):
                        with open(extra, errors="replace") as handle:
                            log.write("\n==> %s\n%s" % (extra, "".join(handle.readlines()[-60:])))
            detail = re.sub(r"(, )?(log|see) \S+", "", detail)
            return verdict, "%s, log %s" % (detail, os.path.relpath(log_path, ROOT)), time.time() - start
        finally:
            if original is not None:
                with open(path, "w") as handle:
                    handle.write(original)
            slots.free.put(slot)

    # each test first runs unmutated, so a failure can be credited to the mutant
    tests = sorted({row[7] for row in rows})
    baseline = {}
    if not args.no_baseline:
        with ThreadPoolExecutor(max_workers=count) as pool:
            for test, outcome in zip(tests, pool.map(lambda t: attempt("baseline_" + t, t), tests)):
                baseline[test] = outcome
                with print_lock:
                    print("%-8s baseline %s (%s)" % ("PASS" if outcome[0] == "SURVIVED" else "FAIL",
                                                     test, outcome[1]), flush=True)

    def one(row):
        before = baseline.get(row[7])
        if before and before[0] != "SURVIVED":
            outcome = ("BASELINE", "test fails without the mutant: " + before[1], 0.0)
        else:
            outcome = attempt("m" + row[0], row[7], row)
        with print_lock:
            print("%-8s %s %s %s:%s %s (%s, %.0f s)" % (outcome[0], row[0], row[1], row[2], row[3],
                                                         row[7], outcome[1], outcome[2]), flush=True)
        return outcome

    ordered = sorted(rows, key=lambda row: (row[7], int(row[0]) if row[0].isdigit() else 0))
    with ThreadPoolExecutor(max_workers=count) as pool:
        outcomes = dict(zip((row[0] for row in ordered), pool.map(one, ordered)))

    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write(RESULT_HEADER)
        for row in rows:
            verdict, detail, seconds = outcomes[row[0]]
            handle.write("\t".join(row[:5] + [row[7], verdict, "%.0f" % seconds, detail]) + "\n")
    killed = sum(1 for outcome in outcomes.values() if outcome[0] == "KILLED")
    tally = {}
    for outcome in outcomes.values():
        tally[outcome[0]] = tally.get(outcome[0], 0) + 1
    print("results in %s: %s" % (os.path.relpath(os.path.join(build_dir, "results.tsv"), ROOT),
                                 ", ".join("%d %s" % (n, v.lower()) for v, n in sorted(tally.items()))))
    print("%d passed, %d failed" % (killed, len(rows) - killed))
    return 0 if killed == len(rows) else 1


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
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                   help="cores; mutants run two cores each")
    r.add_argument("--timeout", type=int, help="seconds per test instead of the runner's")
    r.add_argument("--no-baseline", action="store_true",
                   help="do not run each test unmutated first")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
