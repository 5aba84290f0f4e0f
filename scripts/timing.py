#!/usr/bin/env python3
"""Setup slack of a synthesized design from the reports of syn/timing.tcl."""
import argparse
import collections
import os
import re
import sys

SUMMARY = ("design", "corner", "period", "endpoints", "worst_slack", "tns")
PATH = re.compile(r"^path (-?\d+(?:\.\d+)?) (\S+) (\S+)$")


def fail(message):
    print("FAILED timing: " + message)
    sys.exit(1)


def where(design, pin):
    """Unit path of a pin, such as be.rast.setup, from the instance names."""
    instance = pin.rsplit("/", 1)[0] if "/" in pin else ""
    units = [part[2:] for part in instance.split(".")[:-1] if part.startswith("u_")]
    if design != "chd_top":
        units.insert(0, design[4:] if design.startswith("chd_") else design)
    return ".".join(units[:3]) if units else "(ports)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", help="the flow's reports folder of the design")
    parser.add_argument("--worst", type=int, default=20, help="endpoints to list")
    args = parser.parse_args()

    endpoints_file = os.path.join(args.reports, "timing_endpoints.txt")
    paths_file = os.path.join(args.reports, "timing_paths.txt")
    for name in (endpoints_file, paths_file):
        if not os.path.isfile(name) or os.path.getsize(name) == 0:
            fail("report %s is missing or empty" % name)

    summary = {}
    paths = []
    ended = False
    with open(endpoints_file) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            match = PATH.match(line)
            words = line.split()
            if ended:
                fail("%s:%d: text after the end line" % (endpoints_file, number))
            elif match:
                paths.append((float(match.group(1)), match.group(2), match.group(3)))
            elif line == "end":
                ended = True
            elif len(words) == 2 and words[0] in SUMMARY and words[0] not in summary:
                summary[words[0]] = words[1]
            else:
                fail("%s:%d: unparsed line: %s" % (endpoints_file, number, line))
    if not ended:
        fail("%s has no end line, the run stopped early" % endpoints_file)
    missing = [key for key in SUMMARY if key not in summary]
    if missing:
        fail("%s lacks %s" % (endpoints_file, ", ".join(missing)))
    try:
        period = float(summary["period"])
        worst = float(summary["worst_slack"])
        tns = float(summary["tns"])
        count = int(summary["endpoints"])
    except ValueError as error:
        fail("%s: %s" % (endpoints_file, error))
    if count != len(paths) or not paths:
        fail("%s lists %d endpoints but holds %d" % (endpoints_file, count, len(paths)))
    if abs(paths[0][0] - worst) > 0.05:
        fail("worst endpoint slack %.1f differs from the worst slack %.1f" % (paths[0][0], worst))

    design = summary["design"]
    violating = [path for path in paths if path[0] < 0]
    print("%s at corner %s, clock %.0f ps: worst slack %.1f ps, total negative slack %.1f ps, "
          "%d of %d endpoints violate" % (design, summary["corner"], period, worst, tns,
                                          len(violating), len(paths)))

    print("\n%d worst endpoints" % min(args.worst, len(paths)))
    print("%9s  %-22s %-60s %s" % ("slack", "unit", "endpoint", "startpoint"))
    for slack, start, end in paths[:args.worst]:
        print("%9.1f  %-22s %-60s %s" % (slack, where(design, end), end, start))

    units = collections.OrderedDict()
    for slack, _, end in paths:
        unit = where(design, end)
        entry = units.setdefault(unit, [slack, 0, 0])
        entry[1] += 1
        entry[2] += slack < 0
    print("\nworst slack by unit")
    print("%9s  %9s  %9s  %s" % ("slack", "violating", "endpoints", "unit"))
    for unit, (slack, total, bad) in sorted(units.items(), key=lambda item: item[1][0]):
        print("%9.1f  %9d  %9d  %s" % (slack, bad, total, unit))

    if violating:
        fail("%d endpoints have negative slack, worst %.1f ps" % (len(violating), worst))
    print("\ntiming met")


if __name__ == "__main__":
    main()
