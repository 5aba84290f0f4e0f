#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file."""

import argparse
import collections
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BRANCH_ARMS = ("if", "else", "elsif", "case")
COVER = re.compile(r"\bcover\s+property\b")


def relative(path):
    return os.path.relpath(os.path.normpath(os.path.join(ROOT, path)), ROOT)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001")
                          if "\002" in item)
            fields["f"] = relative(fields.get("f", "?"))
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for item in filter(None, (text or "").split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions, problems = [], []
    if not os.path.exists(path):
        return exclusions, problems
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = line.split(None, 1)
            match = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?)?$", fields[0])
            where = "%s line %d" % (os.path.relpath(path, ROOT), number)
            if not match or len(fields) < 2:
                problems.append("%s: expected <file>[:<line>[-<line>]] <reason>" % where)
                continue
            name = relative(match.group(1))
            if not os.path.exists(os.path.join(ROOT, name)):
                problems.append("%s: %s does not exist" % (where, name))
                continue
            first = int(match.group(2)) if match.group(2) else 1
            last = int(match.group(3) or match.group(2) or 10 ** 9)
            exclusions.append([name, first, last, "%s:%s" % (name, fields[0].partition(":")[2]), 0])
    return exclusions, problems


def excluded(exclusions, name, line):
    for exclusion in exclusions:
        if exclusion[0] == name and exclusion[1] <= line <= exclusion[2]:
            exclusion[4] += 1
            return True
    return False


def cover_statements():
    statements = {}
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv"))):
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                if COVER.search(text.split("//", 1)[0]):
                    statements[(relative(path), number)] = text.strip()
    return statements


def known_covers(path):
    names = set()
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("cover:"):
                    names.add(line.split(None, 1)[0][len("cover:"):])
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="coverage file merged by verilator_coverage -write")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--min", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--uncovered", help="write every missed line and branch to this file")
    parser.add_argument("--known-issues", default=os.path.join(ROOT, "dv", "known_issues.txt"),
                        help="cover points named there as cover:NAME are reported KNOWN")
    options = parser.parse_args()

    exclusions, problems = read_exclusions(options.exclusions)
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    labels = {}
    for fields, count in read_points(options.merged):
        name, line, kind = fields["f"], int(fields.get("l", 0)), fields.get("t")
        if kind == "user" and name.startswith(os.path.join("dv", "checkers", "")):
            covers[(name, line)] += count
            labels[(name, line)] = fields.get("o", "cover")
            continue
        if not name.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
            continue
        for number in line_set(fields.get("S")):
            if not excluded(exclusions, name, number):
                lines[(name, number)] = max(lines[(name, number)], count)
        if (kind == "branch" or fields.get("o") in BRANCH_ARMS) and \
                not excluded(exclusions, name, line):
            branches[(name, line, fields.get("n"), fields.get("o"))] += count

    if not lines:
        problems.append("the coverage file holds no line points of rtl/")

    # per file
    per_file = collections.defaultdict(lambda: ([], []))
    for key, count in lines.items():
        per_file[key[0]][0].append(count > 0)
    for key, count in branches.items():
        per_file[key[0]][1].append(count > 0)
    files = sorted(per_file)
    print("%-40s %-19s %-19s" % ("file", "lines", "branches"))
    for name in files:
        line_hits, arm_hits = per_file[name]
        print("%-40s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d" % (
            name, percent(sum(line_hits), len(line_hits)), sum(line_hits), len(line_hits),
            percent(sum(arm_hits), len(arm_hits)), sum(arm_hits), len(arm_hits)))
    line_hit = sum(1 for count in lines.values() if count)
    arm_hit = sum(1 for count in branches.values() if count)
    line_total = percent(line_hit, len(lines))
    arm_total = percent(arm_hit, len(branches))
    print("%-40s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d" % (
        "total", line_total, line_hit, len(lines), arm_total, arm_hit, len(branches)))

    # continuous assignments carry no line points, so a file of wiring has none
    empty = [relative(path) for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"),
                                                        recursive=True))]
    empty = [name for name in empty if name not in files and not excluded(exclusions, name, 1)]
    if empty:
        print("no line or branch points (wiring only, or in no selected bench): " + " ".join(empty))

    if options.uncovered:
        with open(options.uncovered, "w", encoding="utf-8") as handle:
            for (name, number), count in sorted(lines.items()):
                if not count:
                    handle.write("line   %s:%d\n" % (name, number))
            for (name, number, column, arm), count in sorted(branches.items(),
                                                             key=lambda item: item[0][:2]):
                if not count:
                    handle.write("branch %s:%d %s (column %s)\n" % (name, number, arm, column))

    # cover points
    statements = cover_statements()
    known = known_covers(options.known_issues)
    unhit = 0
    for key in sorted(set(statements) | set(covers)):
        name, number = key
        if excluded(exclusions, name, number):
            continue
        listed = labels.get(key) in known
        if key not in covers:
            print("NOT BUILT cover %s:%d %s" % (name, number, statements[key]))
            unhit += 1
        elif not covers[key] and listed:
            print("KNOWN cover %s:%d %s" % (name, number, labels[key]))
        elif not covers[key]:
            print("UNHIT cover %s:%d %s" % (name, number, labels[key]))
            unhit += 1
    print("%d of %d cover points hit" % (sum(1 for count in covers.values() if count),
                                         len(set(statements) | set(covers))))

    for exclusion in exclusions:
        if not exclusion[4]:
            print("note: exclusion %s matched no coverage point" % exclusion[3].rstrip(":"))
    for problem in problems:
        print("ERROR " + problem)
    failed = bool(problems) or unhit > 0 or line_total < options.min or arm_total < options.min
    print("coverage %s: lines %.1f%%, branches %.1f%% (minimum %.0f%%), %d cover points missed" % (
        "FAILED" if failed else "passed", line_total, arm_total, options.min, unhit))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
