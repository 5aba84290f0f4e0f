#!/usr/bin/env python3
"""Build the Verilator benches and run the tests listed in dv/tests/tests.txt."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BENCHES = os.path.join(ROOT, "dv", "tests", "benches.txt")
TESTS = os.path.join(ROOT, "dv", "tests", "tests.txt")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")
DEFAULT_FILE_LIST = "rtl/chd_top.f"
MIN_VERILATOR = (5, 52)
PASS_LINE = "TEST PASSED"
# wall seconds of the largest bench build on two cores, and of a build whose
# model code the compiler cache holds
BUILD_SECONDS = 240
LINK_SECONDS = 30


def fail(message):
    print("run_tests: " + message, file=sys.stderr)
    sys.exit(2)


def read_rows(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append((number, line.split()))
    return rows


def read_benches():
    if not os.path.exists(BENCHES):
        fail("missing " + os.path.relpath(BENCHES, ROOT))
    benches = {}
    for number, fields in read_rows(BENCHES):
        if len(fields) not in (4, 5):
            fail("benches.txt line %d: expected <bench> <top> <params|-> <tb.cpp> [file list]" % number)
        name, top, params, testbench = fields[:4]
        file_list = fields[4] if len(fields) == 5 else DEFAULT_FILE_LIST
        if name in benches:
            fail("benches.txt line %d: bench %s listed twice" % (number, name))
        overrides = []
        if params != "-":
            for item in params.split(","):
                if not re.match(r"^[A-Za-z_]\w*=\S+$", item):
                    fail("benches.txt line %d: bad parameter %r" % (number, item))
                overrides.append(item)
        benches[name] = {
            "top": top,
            "params": overrides,
            "testbench": testbench,
            "file_list": file_list,
        }
    return benches


def read_tests(path):
    if not os.path.exists(path):
        fail("missing " + os.path.relpath(path, ROOT))
    tests = []
    names = set()
    for number, fields in read_rows(path):
        if len(fields) < 2:
            fail("tests.txt line %d: expected <test> <bench> [args...]" % number)
        if fields[0] in names:
            fail("tests.txt line %d: test %s listed twice" % (number, fields[0]))
        names.add(fields[0])
        timeout = None
        weight = 0
        args = []
        for arg in fields[2:]:
            match = re.match(r"^\+(timeout|weight)=(\d+)$", arg)
            if match and match.group(1) == "timeout":
                timeout = int(match.group(2))
            elif match:
                weight = int(match.group(2))
            elif arg != "+coverage":
                args.append(arg)
        tests.append({"name": fields[0], "bench": fields[1], "args": args, "timeout": timeout,
                      "weight": weight, "coverage": "+coverage" in fields[2:]})
    return tests


def read_known_issues(path):
    known = {}
    for _, fields in read_rows(path):
        known[fields[0]] = " ".join(fields[1:]) or "no reason given"
    return known


def find_verilator():
    verilator = os.environ.get("VERILATOR") or shutil.which("verilator")
    if not verilator:
        fail("verilator not found on PATH")
    try:
        version = subprocess.run([verilator, "--version"], capture_output=True, text=True,
                                 check=True).stdout
    except (OSError, subprocess.CalledProcessError) as error:
        fail("cannot run %s: %s" % (verilator, error))
    match = re.search(r"Verilator (\d+)\.(\d+)", version)
    if not match or (int(match.group(1)), int(match.group(2))) < MIN_VERILATOR:
        fail("%s is %s, need Verilator %d.%03d or newer" %
             (verilator, version.strip(), MIN_VERILATOR[0], MIN_VERILATOR[1]))
    return verilator


class Tokens:
    """Counting pool of cores shared by bench builds and test runs, served by
    priority (lowest first) and in the order asked for within a priority."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.serial = 0
        self.condition = threading.Condition()

    def reserve(self, priority=0):
        with self.condition:
            self.serial += 1
            ticket = (priority, self.serial)
            self.waiting.append(ticket)
            self.waiting.sort()
        return ticket

    def take(self, wanted, ticket=None, priority=0):
        wanted = min(wanted, self.count)
        ticket = ticket or self.reserve(priority)
        with self.condition:
            while self.waiting[0] != ticket or self.free < wanted:
                self.condition.wait()
            self.waiting.pop(0)
            self.free -= wanted
            self.condition.notify_all()
        return wanted

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def list_weight(path, seen=None):
    """Bytes of Verilog named by a file list, nested lists included."""
    seen = seen if seen is not None else set()
    if path in seen or not os.path.exists(path):
        return 0
    seen.add(path)
    folder = os.path.dirname(path)
    total = 0
    tokens = open(path, encoding="utf-8").read().split()
    for index, token in enumerate(tokens):
        if token in ("-F", "-f") and index + 1 < len(tokens):
            total += list_weight(os.path.join(folder, tokens[index + 1]), seen)
        elif token.endswith((".v", ".sv")):
            file_path = os.path.join(folder, token)
            if os.path.exists(file_path):
                total += os.path.getsize(file_path)
    return total


def sources(pattern_dir):
    folder = os.path.join(ROOT, pattern_dir)
    if not os.path.isdir(folder):
        return []
    return sorted(os.path.join(folder, name) for name in os.listdir(folder)
                  if name.endswith(".cpp"))


def checker_files():
    folder = os.path.join(ROOT, "dv", "checkers")
    if not os.path.isdir(folder):
        return []
    return sorted(os.path.join(folder, name) for name in os.listdir(folder)
                  if name.endswith(".sv"))


def run_timed(command, timeout, **options):
    """Exit status of a command (None after a time-out, when it is killed) and
    the processor seconds of it and its children, which load on the machine
    does not inflate as it does the wall-clock time."""
    process = subprocess.Popen(command, **options)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            process.kill()
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = -9
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.1)


ASSERT_CTL_QUERY = re.compile(r"\b(\w+(?:->\w+)*)->assertCtlGet\(")
ASSERT_CTL_TABLE = re.compile(r"\bchd::assert_ctl\((\w+(?:->\w+)*), ")
ASSERT_CTL_CHANGE = re.compile(r"\bassert(?:Ctl|OnSet|OnClear|On)\s*\(")


def table_assert_control(obj_dir, user_sources):
    """Number of the generated model's assertion-control queries that go to
    chd::assert_ctl (dv/harness/assert_ctl.h), none where the model or a
    testbench source changes assertion control."""
    generated = sorted(os.path.join(obj_dir, name) for name in os.listdir(obj_dir)
                       if name.endswith((".cpp", ".h")))
    texts = {}
    for path in generated + user_sources:
        with open(path, encoding="utf-8", errors="replace") as handle:
            texts[path] = handle.read()
    keep = any(ASSERT_CTL_CHANGE.search(text) for text in texts.values())
    swapped = 0
    rewritten = set()
    for path in generated:
        if keep:
            text, count = ASSERT_CTL_TABLE.subn(r"\1->assertCtlGet(", texts[path])
        else:
            text, count = ASSERT_CTL_QUERY.subn(r"chd::assert_ctl(\1, ", texts[path])
        if count:
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(text)
            rewritten.add(path)
        swapped += text.count("chd::assert_ctl(")

    # Verilator skips an unchanged design only when its outputs keep the sizes
    # and times it recorded, so the records of rewritten files are renewed
    for name in os.listdir(obj_dir):
        if not name.endswith("__verFiles.dat") or not rewritten:
            continue
        stamps = os.path.join(obj_dir, name)
        with open(stamps, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        for index, line in enumerate(lines):
            match = re.match(r'^T\s.*\s(".*?") "(.*)"$', line)
            if match and match.group(2) in rewritten:
                stat = os.stat(match.group(2))
                lines[index] = 'T %9d %8d %11d %11d %11d %11d %s "%s"' % (
                    stat.st_size, stat.st_ino, stat.st_mtime_ns // 10**9, stat.st_mtime_ns % 10**9,
                    stat.st_ctime_ns // 10**9, stat.st_ctime_ns % 10**9, match.group(1),
                    match.group(2))
        with open(stamps, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
    return swapped


def compiler_environment(build_dir):
    """Environment of a build, with the compiler cache of the build folder."""
    environment = dict(os.environ)
    if "OBJCACHE" not in environment and shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", os.path.join(build_dir, "ccache"))
        environment.setdefault("CCACHE_BASEDIR", ROOT)
    return environment


def support_sources():
    return sources("dv/harness") + sources("dv/model")


def build_model(group, bench, testbenches, verilator, build_dir, jobs, opt, build_timeout,
                coverage=False):
    """Verilate one top module and parameter set and compile it, with the
    harness and reference model, into build_dir/models/<group>/obj, where every
    bench of that set links its own testbench against it."""
    model_dir = os.path.join(build_dir, "models", group)
    obj_dir = os.path.join(model_dir, "obj")
    os.makedirs(model_dir, exist_ok=True)
    log_path = os.path.join(model_dir, "build.log")
    file_list = os.path.join(ROOT, bench["file_list"])
    if not os.path.exists(file_list):
        with open(log_path, "w", encoding="utf-8") as log:
            log.write("file list %s is missing\n" % bench["file_list"])
        return None, "file list %s is missing" % bench["file_list"], 0.0

    command = [
        verilator, "--cc", "--assert",
        "--x-assign", "unique", "--x-initial", "unique",
        "-j", str(jobs),
        # one object per generated file, whatever the cores: the same processor
        # time as grouped files, and the compiler cache then serves every file a
        # mutant or another core count leaves unchanged
        "--output-groups", "0",
        "--top-module", bench["top"],
        "--Mdir", obj_dir,
        "+incdir+" + os.path.join(ROOT, "rtl", "include"),
        # found on the include path, so the generated header names no folder of the tree
        "--compiler-include", "assert_ctl.h",
    ]
    for folder in ("dv/harness", "dv/model", "dv/tests"):
        command += ["-CFLAGS", "-I" + os.path.join(ROOT, folder)]
    for item in bench["params"]:
        command.append("-G" + item)
    command += ["-F", file_list]
    command += checker_files()
    if coverage:
        # the bound dump module writes the coverage file when the testbench calls final()
        command += ["--coverage-line", "--coverage-user", "+define+CHD_COVERAGE_TOP=" + bench["top"],
                    os.path.join(ROOT, "dv", "coverage", "chd_coverage_dump.sv")]
    support = support_sources()
    folders = sorted({os.path.dirname(path) for path in support})
    objects = " ".join(os.path.splitext(os.path.basename(path))[0] + ".o" for path in support)
    # the model's evaluation code at the chosen level, its run-once initial code
    # unoptimized, which halves the build; the harness and reference model once
    make = ["make", "-C", obj_dir, "-f", "chd_model.mk", "-j", str(jobs),
            "OPT_FAST=" + opt, "OPT_SLOW=-O0", "OPT_GLOBAL=-O2", "chd_model"]
    rules = "include V%s.mk\nVPATH += %s\nchd_model: $(VM_PREFIX)__ALL.a $(VK_GLOBAL_OBJS) %s\n" % (
        bench["top"], " ".join(folders), objects)

    environment = compiler_environment(build_dir)
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n\n")
        log.flush()
        status, cpu = run_timed(command, build_timeout, cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT, env=environment)
        if status == 0:
            harness = os.path.join(ROOT, "dv", "harness")
            swapped = table_assert_control(obj_dir, testbenches + sorted(
                os.path.join(harness, name) for name in os.listdir(harness)
                if name.endswith((".cpp", ".h"))))
            log.write("\n%d assertion-control queries answered from a table\n\n" % swapped)
            with open(os.path.join(obj_dir, "chd_model.mk"), "w", encoding="utf-8") as handle:
                handle.write(rules)
            log.write(" ".join(make) + "\n\n")
            log.flush()
            left = max(1, build_timeout - (time.time() - start))
            status, make_cpu = run_timed(make, left, cwd=ROOT, stdout=log,
                                         stderr=subprocess.STDOUT, env=environment)
            cpu += make_cpu
    if status is None:
        return None, "model build timed out after %d s" % build_timeout, cpu
    if status != 0:
        return None, "model build failed, see %s" % os.path.relpath(log_path, ROOT), cpu
    return obj_dir, "model built in %.0f s, %.0f s cpu" % (time.time() - start, cpu), cpu


def link_bench(name, bench, obj_dir, build_dir, jobs, opt, build_timeout):
    """Compile a bench's testbench and link it against its built model."""
    bench_dir = os.path.join(build_dir, name)
    os.makedirs(bench_dir, exist_ok=True)
    log_path = os.path.join(bench_dir, "build.log")
    binary = os.path.join(bench_dir, "V" + name)
    testbench = os.path.join(ROOT, "dv", "tests", bench["testbench"])
    if not os.path.exists(testbench):
        with open(log_path, "w", encoding="utf-8") as log:
            log.write("testbench %s is missing\n" % bench["testbench"])
        return None, "testbench %s is missing" % bench["testbench"], 0.0
    if os.path.exists(binary):
        os.remove(binary)
    support = " ".join(os.path.join(obj_dir, os.path.splitext(os.path.basename(path))[0] + ".o")
                       for path in support_sources())
    make = ["make", "-C", bench_dir, "-I", obj_dir, "-f", "chd_bench.mk", "-j", str(jobs),
            "OPT_FAST=" + opt, "USER_CPPFLAGS=-I" + obj_dir,
            "VM_USER_CLASSES=" + os.path.splitext(bench["testbench"])[0], "chd_bench"]
    with open(os.path.join(bench_dir, "chd_bench.mk"), "w", encoding="utf-8") as handle:
        handle.write("include V%s.mk\nVPATH += %s\nchd_bench: $(VK_USER_OBJS)\n"
                     "\t$(LINK) $(LDFLAGS) $^ %s $(addprefix %s/,$(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a) "
                     "$(LOADLIBES) $(LDLIBS) $(LIBS) -o %s\n" % (
                         bench["top"], os.path.dirname(testbench), support, obj_dir, binary))
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(make) + "\n\n")
        log.flush()
        status, cpu = run_timed(make, build_timeout, cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT, env=compiler_environment(build_dir))
    if status is None:
        return None, "link timed out after %d s" % build_timeout, cpu
    if status != 0 or not os.path.exists(binary):
        return None, "build failed, see %s" % os.path.relpath(log_path, ROOT), cpu
    return binary, "linked in %.0f s, %.0f s cpu" % (time.time() - start, cpu), cpu


def run_test(test, binary, build_dir, timeout, coverage=False):
    test_dir = os.path.join(build_dir, "tests", test["name"])
    os.makedirs(test_dir, exist_ok=True)
    log_path = os.path.join(test_dir, "run.log")
    args = list(test["args"])
    if not any(arg.startswith("+verilator+seed+") for arg in args):
        args.append("+verilator+seed+%d" % (zlib.crc32(test["name"].encode()) % 2147483647 + 1))
    if not any(arg.startswith("+verilator+rand+reset+") for arg in args):
        args.append("+verilator+rand+reset+2")
    if coverage:
        coverage_path = os.path.join(test_dir, "coverage.dat")
        if os.path.exists(coverage_path):
            os.remove(coverage_path)
        args.append("+verilator+coverage+file+" + coverage_path)
    command = [binary] + args
    start = time.time()
    with open(log_path, "w", encoding="utf-8", errors="replace") as log:
        log.write(" ".join(command) + "\n\n")
        log.flush()
        status, cpu = run_timed(command, timeout, cwd=test_dir, stdout=log,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        output = log.read()
    elapsed = time.time() - start
    relative_log = os.path.relpath(log_path, ROOT)
    if status is None:
        return False, "timed out after %d s, log %s" % (timeout, relative_log), cpu
    if status != 0:
        return False, "exit %d after %.1f s, log %s" % (status, elapsed, relative_log), cpu
    if not any(line.strip() == PASS_LINE for line in output.splitlines()):
        return False, "no '%s' line, log %s" % (PASS_LINE, relative_log), cpu
    if coverage and not os.path.exists(coverage_path):
        return False, "no coverage file written, log %s" % relative_log, cpu
    return True, "%.1f s, %.1f s cpu" % (elapsed, cpu), cpu


def read_results(path):
    """Seconds of each test in a results file of an earlier run."""
    seconds = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 3 and fields[0] != "test":
                    try:
                        seconds[fields[0]] = float(fields[2])
                    except ValueError:
                        pass
    return seconds


def write_results(path, results, durations, processor, builds, earlier):
    """State, wall and processor seconds of every test run, with the seconds
    of earlier runs of tests not run this time, for ordering and for
    scripts/mutants.py, then one row for every model build and link."""
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("test\tstate\tseconds\tcpu\n")
        for name in sorted(set(results) | set(earlier)):
            if name.startswith(("model:", "link:")):
                continue
            if name in results:
                handle.write("%s\t%s\t%.1f\t%.1f\n" % (name, results[name], durations.get(name, 0.0),
                                                     processor.get(name, 0.0)))
            else:
                handle.write("%s\tnotrun\t%.1f\t\n" % (name, earlier[name]))
        for name in sorted(builds):
            built, seconds, cpu = builds[name]
            handle.write("%s\t%s\t%.1f\t%.1f\n" % (name, "built" if built else "failed", seconds, cpu))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(
        os.environ.get("BUILD", os.path.join(ROOT, "build")), "tests"))
    parser.add_argument("--bench", action="append", default=[],
                        help="run only the tests of this bench (repeatable, glob)")
    parser.add_argument("--test", action="append", default=[],
                        help="run only this test (repeatable, glob)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--list", action="store_true", help="list the selected tests and exit")
    parser.add_argument("--timeout", type=int, default=600,
                        help="seconds per test unless the test gives +timeout=S")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the benches")
    parser.add_argument("--tests-file", action="append", default=[],
                        help="test list instead of dv/tests/tests.txt (repeatable)")
    parser.add_argument("--known-issues", default=KNOWN_ISSUES,
                        help="known-issues list instead of dv/known_issues.txt")
    parser.add_argument("--coverage", action="store_true",
                        help="count coverage in every test, not only in those marked +coverage")
    options = parser.parse_args()

    benches = read_benches()
    tests = []
    for path in options.tests_file or [TESTS]:
        tests += read_tests(path)
    if len({test["name"] for test in tests}) < len(tests):
        fail("a test is listed twice across the test lists")
    known = read_known_issues(options.known_issues)

    selected = tests
    if options.bench:
        selected = [test for test in selected
                    if any(fnmatch.fnmatchcase(test["bench"], pattern) for pattern in options.bench)]
        for pattern in options.bench:
            if not any(fnmatch.fnmatchcase(name, pattern) for name in benches):
                fail("no bench matches %s" % pattern)
    if options.test:
        for pattern in options.test:
            if not any(fnmatch.fnmatchcase(test["name"], pattern) for test in tests):
                fail("no test matches %s" % pattern)
        selected = [test for test in selected
                    if any(fnmatch.fnmatchcase(test["name"], pattern) for pattern in options.test)]

    # a test marked +coverage runs on a copy of its bench whose model is built
    # with line, branch and cover-point coverage, and writes tests/<test>/coverage.dat
    for name in list(benches):
        benches[name]["coverage"] = False
        benches[name + "_coverage"] = dict(benches[name], coverage=True)
    for test in selected:
        if (test["coverage"] or options.coverage) and test["bench"] in benches:
            test["bench"] += "_coverage"

    if options.list:
        for test in selected:
            note = "  [known issue: %s]" % known[test["name"]] if test["name"] in known else ""
            print("%-40s %-24s %s%s" % (test["name"], test["bench"], " ".join(test["args"]), note))
        return 0

    if not selected:
        print("no tests selected")
        print("0 passed, 0 failed")
        return 1

    verilator = find_verilator()
    build_dir = os.path.abspath(options.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    jobs = max(1, options.jobs)
    tokens = Tokens(jobs)
    # the largest designs get two cores each when cores are short
    weights = {name: list_weight(os.path.join(ROOT, benches[name]["file_list"]))
               for name in {test["bench"] for test in selected if test["bench"] in benches}}
    needed = sorted(weights, key=lambda name: (-weights[name], name))
    share = max(1, jobs // max(1, min(len(needed), jobs)))
    heaviest = max(weights.values()) if weights else 0
    build_jobs = {name: max(share, 2 if weights[name] * 4 > heaviest * 3 else 1) for name in needed}

    # builds and tests queue for cores longest path first: a test's path is its
    # run time, a bench's is its build and its longest test. A run time is the
    # test's +weight or its seconds in the last run in this folder, whichever
    # is longer; a build is reckoned from the Verilog it reads
    last_seconds = read_results(os.path.join(build_dir, "results.tsv"))
    expected = {test["name"]: max(test["weight"], last_seconds.get(test["name"], 0.0))
                for test in selected}
    longest = {name: max(expected[test["name"]] for test in selected if test["bench"] == name)
               for name in needed}
    build_seconds = {name: BUILD_SECONDS * weights[name] / max(1, heaviest) for name in needed}
    needed.sort(key=lambda name: (-build_seconds[name] - longest[name], name))

    # benches of one top module, parameter set and file list share one model,
    # named after the first of them in benches.txt: the first bench needed
    # builds it, the others wait for it and only link their testbench
    def model_key(bench):
        return (bench["top"], tuple(sorted(bench["params"])), bench["file_list"], bench["coverage"])

    group_of = {}
    members = {}
    for name, bench in benches.items():
        group = group_of.setdefault(model_key(bench), name)
        members.setdefault(group, []).append(name)
    group = {name: group_of[model_key(benches[name])] for name in needed}
    covered = {name: benches[name]["coverage"] for name in needed}
    leader = {}
    first_of = {}
    for name in needed:
        if group[name] in first_of:
            leader[name] = first_of[group[name]]
        else:
            first_of[group[name]] = name
    path = {}
    for name in needed:
        if name in leader:
            path[name] = LINK_SECONDS + longest[name]
        else:
            path[name] = build_seconds[name] + LINK_SECONDS + max([longest[name]] + [
                LINK_SECONDS + longest[other] for other in leader if leader[other] == name])
    needed.sort(key=lambda name: (-path[name], name))
    models = {}
    builds = {}
    built = {name: threading.Event() for name in needed}

    print_lock = threading.Lock()
    results = {}
    durations = {}
    processor = {}

    def report(line):
        with print_lock:
            print(line, flush=True)

    def finish(test, passed, detail, seconds=0.0, cpu=0.0):
        name = test["name"]
        durations[name] = seconds
        processor[name] = cpu
        if name in known:
            if passed:
                state, line = "xpass", "PASS  %s (%s, listed in known issues)" % (name, detail)
            else:
                state, line = "xfail", "KNOWN %s (%s: %s)" % (name, known[name], detail)
        else:
            state = "pass" if passed else "fail"
            line = "%s  %s (%s)" % ("PASS" if passed else "FAIL", name, detail)
        results[name] = state
        report(line)

    def run_one(test, binary):
        taken = tokens.take(1, priority=-expected[test["name"]])
        try:
            limit = options.timeout if test["timeout"] is None else test["timeout"]
            # coverage counters slow the model about twofold
            limit *= 2 if covered[test["bench"]] else 1
            start = time.time()
            passed, detail, cpu = run_test(test, binary, build_dir, limit, covered[test["bench"]])
        finally:
            tokens.give(taken)
        finish(test, passed, detail, time.time() - start, cpu)

    # a thread for every test, so each queues for its cores by priority as soon
    # as its bench is built; the core pool limits what runs
    with ThreadPoolExecutor(max_workers=max(jobs, len(selected))) as runners:

        def build_one(name, wanted, ticket=None):
            if name in leader:
                built[leader[name]].wait()
            taken = tokens.take(wanted, ticket, priority=-path[name])
            try:
                if name not in leader:
                    testbenches = sorted({os.path.join(ROOT, "dv", "tests", benches[member]["testbench"])
                                          for member in members[group[name]]})
                    start = time.time()
                    models[name] = build_model(group[name], benches[name], testbenches, verilator,
                                               build_dir, taken, options.opt, options.build_timeout,
                                               covered[name])
                    builds["model:" + group[name]] = (models[name][0] is not None,
                                                      time.time() - start, models[name][2])
                    report("%s %s (%s)" % ("MODEL" if models[name][0] else "NOMODEL", group[name],
                                           models[name][1]))
            finally:
                if name not in leader:
                    built[name].set()
            try:
                obj_dir, detail, _ = models[leader.get(name, name)]
                binary = None
                if obj_dir:
                    start = time.time()
                    binary, detail, cpu = link_bench(name, benches[name], obj_dir, build_dir, taken,
                                                     options.opt, options.build_timeout)
                    builds["link:" + name] = (binary is not None, time.time() - start, cpu)
            finally:
                tokens.give(taken)
            report("%s %s (%s)" % ("BUILD" if binary else "NOBUILD", name, detail))
            own = [test for test in selected if test["bench"] == name]
            own.sort(key=lambda test: -expected[test["name"]])
            for test in own:
                if binary:
                    runners.submit(run_one, test, binary)
                else:
                    finish(test, False, "bench %s did not build" % name)

        for test in selected:
            if test["bench"] not in benches:
                finish(test, False, "bench %s is not in benches.txt" % test["bench"])

        # with a compiler cache, one bench is built first with every core so the
        # others find the shared objects in the cache
        if shutil.which("ccache") and len(needed) > 1:
            first = [name for name in needed if name not in leader][-1]
            build_one(first, jobs)
            needed.remove(first)
        builders = []
        for name in needed:
            # a follower asks for its cores once its leader is built
            ticket = None if name in leader else tokens.reserve(-path[name])
            wanted = 1 if name in leader else build_jobs[name]
            builder = threading.Thread(target=build_one, args=(name, wanted, ticket))
            builder.start()
            builders.append(builder)
        for builder in builders:
            builder.join()

    write_results(os.path.join(build_dir, "results.tsv"), results, durations, processor, builds,
                  last_seconds)
    # the coverage files of this run, for make coverage
    with open(os.path.join(build_dir, "coverage_files.txt"), "w", encoding="utf-8") as handle:
        for test in selected:
            path = os.path.join(build_dir, "tests", test["name"], "coverage.dat")
            if covered.get(test["bench"]) and os.path.exists(path):
                handle.write(path + "\n")
    cpu_tests = sum(processor.values())
    cpu_builds = sum(cpu for _, _, cpu in builds.values())
    print("processor seconds: %.0f in %d builds, %.0f in %d tests" % (
        cpu_builds, len(builds), cpu_tests, len(processor)))
    passed = sum(1 for state in results.values() if state in ("pass", "xpass"))
    failed = sum(1 for state in results.values() if state == "fail")
    known_failures = sum(1 for state in results.values() if state == "xfail")
    if known_failures:
        print("%d known failures, listed in %s" % (known_failures,
                                                   os.path.relpath(options.known_issues, ROOT)))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
