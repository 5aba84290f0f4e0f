#!/usr/bin/env python3
"""Setup and hold slack of the linked design from syn/timing.tcl, the synthesis figures of each
unit, or the RTL files each unit netlist depends on."""
import argparse
import collections
import os
import re
import sys

SUMMARY = ("design", "corner", "period", "endpoints", "worst_slack", "tns",
           "hold_corner", "hold_launch", "hold_worst_slack", "hold_tns", "hold_listed")
PATH = re.compile(r"^path (-?\d+(?:\.\d+)?) (\d+|-) (\S+) (\S+)$")
HOLD = re.compile(r"^hold (-?\d+(?:\.\d+)?) (\d+|-) (\S+) (\S+) (\S+) (-?\d+\.\d+) (-?\d+\.\d+)$")
FLOP = re.compile(r"^(ASYNC_)?S?DFF")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
STAT_CELL = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)$")
STAT_AREA = re.compile(r"Chip area for module '\\?(\S+)': (\S+)")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s+\($")
REGISTER_SUFFIX = re.compile(r"(\[\d+\])*(\$_\S*)?$")
INSTANTIATION = re.compile(r"^\s*(\w+)\s+(?:#\s*\(|\w+\s*\()", re.M)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def fail(message):
    print("FAILED " + message)
    sys.exit(1)


def where(design, pin):
    """Unit of a pin: the unit instance it sits in, the glue of fe, be or top, or a port."""
    pin = pin.replace("\\", "")
    parts = pin.split("/")
    if len(parts) == 1:
        return "(port)"
    if design != "chd_top":
        return design[4:] if design.startswith("chd_") else design
    names = [name[2:] for name in parts[0].split(".") if name.startswith("u_")]
    if len(parts) > 2:
        return ".".join(names)
    return (names[0] if names and names[0] in ("fe", "be") else "top") + " own"


def end_kind(pin, cell):
    if cell == "-":
        return "port"
    if cell.startswith("fake"):
        return "macro"
    if FLOP.match(cell) and pin.rsplit("/", 1)[-1] == "D":
        return "flop D"
    return "other"


def read_endpoints(reports):
    endpoints_file = os.path.join(reports, "timing_endpoints.txt")
    paths_files = [os.path.join(reports, name) for name in ("timing_paths.txt", "timing_hold_paths.txt")]
    for name in [endpoints_file] + paths_files:
        if not os.path.isfile(name) or os.path.getsize(name) == 0:
            fail("timing: report %s is missing or empty" % name)

    summary = {}
    missing = []
    paths = []
    holds = []
    ended = False
    with open(endpoints_file) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            match = PATH.match(line) or HOLD.match(line)
            words = line.split()
            if ended:
                fail("timing: %s:%d: text after the end line" % (endpoints_file, number))
            elif match:
                depth = None if match.group(2) == "-" else int(match.group(2))
                path = (float(match.group(1)), depth, match.group(3), match.group(4))
                if words[0] == "path":
                    paths.append(path)
                else:
                    holds.append(path + (end_kind(match.group(4), match.group(5)),
                                         float(match.group(6)), float(match.group(7))))
            elif line == "end":
                ended = True
            elif len(words) == 2 and words[0] == "missing":
                missing.append(words[1])
            elif len(words) == 2 and words[0] in SUMMARY and words[0] not in summary:
                summary[words[0]] = words[1]
            else:
                fail("timing: %s:%d: unparsed line: %s" % (endpoints_file, number, line))
    if not ended:
        fail("timing: %s has no end line, the run stopped early" % endpoints_file)
    absent = [key for key in SUMMARY if key not in summary]
    if absent:
        fail("timing: %s lacks %s" % (endpoints_file, ", ".join(absent)))
    try:
        count = int(summary["endpoints"])
        hold_count = int(summary["hold_listed"])
        for key in ("period", "worst_slack", "tns", "hold_launch", "hold_worst_slack", "hold_tns"):
            summary[key] = float(summary[key])
    except ValueError as error:
        fail("timing: %s: %s" % (endpoints_file, error))
    for kind, listed, found, worst in (("endpoints", count, paths, "worst_slack"),
                                       ("hold endpoints", hold_count, holds, "hold_worst_slack")):
        if listed != len(found) or not found:
            fail("timing: %s lists %d %s but holds %d" % (endpoints_file, listed, kind, len(found)))
        if abs(found[0][0] - summary[worst]) > 0.05:
            fail("timing: worst of the %s %.1f differs from the worst slack %.1f"
                 % (kind, found[0][0], summary[worst]))
    return summary, missing, paths, holds


def print_paths(title, design, paths):
    print("\n%s" % title)
    print("%9s  %5s  %-14s %-14s %s" % ("slack", "depth", "start unit", "end unit", "startpoint -> endpoint"))
    for slack, depth, start, end in paths:
        print("%9.1f  %5s  %-14s %-14s %s -> %s" % (slack, "-" if depth is None else depth,
                                                  where(design, start), where(design, end), start, end))


def hold_bound(path, launch):
    """Hold slack of the end pin when a flip-flop drives it through a bare wire."""
    requirement, uncertainty = path[5], path[6]
    return round(launch - requirement - uncertainty, 1)


def left_to_repair(path, launch):
    """A macro pin or output port that misses hold by no more than its bound, which only a
    hold buffer can close."""
    return path[0] < 0 and path[4] in ("macro", "port") and path[0] >= hold_bound(path, launch)


def count_kinds(paths, kinds):
    counts = collections.Counter(path[4] for path in paths)
    return ", ".join("%s %d" % (name, counts[kind]) for kind, name in kinds)


def print_holds(title, design, holds, launch):
    print("\n%s" % title)
    print("%9s  %9s  %5s  %-14s %-14s %-6s  %s" % ("slack", "bound", "depth", "start unit", "end unit",
                                                   "end", "startpoint -> endpoint"))
    for path in holds:
        slack, depth, start, end, kind = path[:5]
        bound = "%.1f" % hold_bound(path, launch) if kind in ("macro", "port") else "-"
        print("%9.1f  %9s  %5s  %-14s %-14s %-6s  %s -> %s" % (
            slack, bound, "-" if depth is None else depth, where(design, start), where(design, end),
            kind, start, end))


def timing(args):
    summary, missing, paths, holds = read_endpoints(args.reports)
    design = summary["design"]
    violating = [path for path in paths if path[0] < 0]
    launch = summary["hold_launch"]
    hold_violating = [path for path in holds if path[0] < 0]
    hold_left = [path for path in hold_violating if left_to_repair(path, launch)]
    hold_failing = [path for path in hold_violating if not left_to_repair(path, launch)]
    print("%s at corner %s, clock %.0f ps: worst slack %.1f ps, total negative slack %.1f ps, "
          "%d of %d endpoints violate" % (design, summary["corner"], summary["period"],
                                          summary["worst_slack"], summary["tns"], len(violating),
                                          len(paths)))
    print("%s at corner %s, hold: worst slack %.1f ps, total negative slack %.1f ps, "
          "%d endpoints violate" % (design, summary["hold_corner"], summary["hold_worst_slack"],
                                    summary["hold_tns"], len(hold_violating)))
    print("hold left to layout repair: %d endpoints (%s)%s" % (
        len(hold_left), count_kinds(hold_left, (("macro", "macro pins"), ("port", "output ports"))),
        ", worst %.1f ps" % hold_left[0][0] if hold_left else ""))
    print("hold beyond layout repair: %d endpoints (%s)%s" % (
        len(hold_failing), count_kinds(hold_failing, (("flop D", "flip-flop D pins"), ("macro", "macro pins"),
                                                      ("port", "output ports"), ("other", "other pins"))),
        ", worst %.1f ps" % hold_failing[0][0] if hold_failing else ""))

    print_paths("%d worst endpoints" % min(args.worst, len(paths)), design, paths[:args.worst])
    crossing = [path for path in paths if where(design, path[2]) != where(design, path[3])]
    print_paths("%d worst endpoints reached from another unit or a port" % min(args.worst, len(crossing)),
                design, crossing[:args.worst])
    internal = [path for path in violating if where(design, path[2]) == where(design, path[3])]
    groups = collections.OrderedDict()
    for path in internal:
        register = REGISTER_SUFFIX.sub("", path[3].rsplit("/", 1)[0])
        groups.setdefault((path[2], register), []).append(path)
    print("\n%d violating endpoints reached from inside their own unit, by startpoint and end register"
          % len(internal))
    print("%9s  %5s  %9s  %-14s %s" % ("slack", "depth", "endpoints", "unit", "startpoint -> end register"))
    for (start, register), members in list(groups.items())[:args.worst]:
        slack, depth = members[0][0], members[0][1]
        print("%9.1f  %5s  %9d  %-14s %s -> %s" % (slack, "-" if depth is None else depth, len(members),
                                                  where(design, start), start, register))

    units = collections.OrderedDict()
    for slack, _, start, end in paths:
        entry = units.setdefault(where(design, end), [slack, 0, 0, start, end])
        entry[1] += 1
        entry[2] += slack < 0
    print("\nworst slack by unit of the endpoint")
    print("%9s  %9s  %9s  %-14s %s" % ("slack", "violating", "endpoints", "unit", "worst path"))
    for unit, (slack, total, bad, start, end) in sorted(units.items(), key=lambda item: item[1][0]):
        print("%9.1f  %9d  %9d  %-14s %s -> %s" % (slack, bad, total, unit, start, end))

    passing = holds[len(hold_violating):]
    print_holds("%d worst hold endpoints beyond layout repair" % min(args.worst, len(hold_failing)), design,
                hold_failing[:args.worst], launch)
    print_holds("%d worst hold endpoints left to layout repair" % min(args.worst, len(hold_left)), design,
                hold_left[:args.worst], launch)
    print_holds("%d closest passing hold endpoints" % min(args.worst, len(passing)), design,
                passing[:args.worst], launch)
    groups = collections.OrderedDict()
    for path in hold_violating:
        key = (where(design, path[2]), where(design, path[3]), path[4])
        groups.setdefault(key, []).append(path)
    print("\nviolating hold endpoints by unit of the start, unit of the end and kind of end pin, with "
          "those left to layout repair")
    print("%9s  %9s  %9s  %-14s %-14s %-6s  %s" % ("slack", "endpoints", "left", "start unit", "end unit",
                                                   "end", "worst path"))
    for (start_unit, end_unit, kind), members in groups.items():
        slack, _, start, end = members[0][:4]
        left = sum(left_to_repair(path, launch) for path in members)
        print("%9.1f  %9d  %9d  %-14s %-14s %-6s  %s -> %s" % (slack, len(members), left, start_unit,
                                                             end_unit, kind, start, end))

    stale = []
    if args.stale:
        with open(args.stale) as handle:
            stale = handle.read().split()
    if missing:
        print("\nunits without a netlist, linked as empty modules: %s" % " ".join(missing))
    if stale:
        print("\nunits whose netlist is older than their RTL: %s" % " ".join(stale))
    if missing or stale:
        fail("timing: %d units not linked, %d linked from older RTL" % (len(missing), len(stale)))
    if violating:
        print("FAILED timing: %d endpoints have negative slack, worst %.1f ps"
              % (len(violating), summary["worst_slack"]))
    if hold_failing:
        print("FAILED timing: %d endpoints have negative hold slack beyond layout repair at corner %s, "
              "worst %.1f ps" % (len(hold_failing), summary["hold_corner"], hold_failing[0][0]))
    if violating or hold_failing:
        sys.exit(1)
    if hold_left:
        print("\ntiming met, hold at %d endpoints left to layout repair" % len(hold_left))
    else:
        print("\ntiming met")


def unit_figures(folder, unit):
    base = os.path.join(folder, unit)
    stat_file = os.path.join(base, "reports", "asap7", unit, "base", "synth_stat.txt")
    netlist = os.path.join(base, "results", "asap7", unit, "base", "1_2_yosys.v")
    if not os.path.isfile(stat_file) or not os.path.isfile(netlist):
        return None
    figures = {"cells": None, "area": None, "macros": collections.Counter(),
               "flops": collections.Counter(), "boxes": collections.Counter()}
    with open(stat_file) as handle:
        for line in handle:
            match = STAT_CELLS.match(line)
            if match and figures["cells"] is None:
                figures["cells"] = int(match.group(1))
            match = STAT_AREA.search(line)
            if match and match.group(1) == unit:
                figures["area"] = float(match.group(2))
            match = STAT_CELL.match(line)
            if match and match.group(2).startswith("fake"):
                figures["macros"][match.group(2)] += int(match.group(1))
    with open(netlist) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire"):
                continue
            cell = match.group(1)
            if cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
                name = REGISTER_SUFFIX.sub("", match.group(2).lstrip("\\"))
                figures["flops"][name] += 1
            elif cell.startswith("chd_"):
                figures["boxes"][cell] += 1
    if figures["cells"] is None or figures["area"] is None:
        fail("synth: %s lacks the cell count or the area of %s" % (stat_file, unit))
    try:
        with open(os.path.join(base, "usage.txt")) as handle:
            seconds, kilobytes = handle.read().split()
        figures["seconds"] = float(seconds)
        figures["memory"] = int(kilobytes) / 1048576.0
    except (OSError, ValueError):
        fail("synth: %s/usage.txt is missing or unparsed" % base)
    with open(os.path.join(base, "tree.txt")) as handle:
        lines = handle.read().split("\n")
        figures["tree"] = lines[0].split(" ")[0] + (" modified" if lines[1:] and lines[1] else "")
    return figures


def synth(args):
    print("%-14s %9s %10s %7s %8s %7s  %s" % ("unit", "cells", "area um2", "flops", "minutes", "peak GB", "tree"))
    totals = [0, 0.0, 0, 0.0]
    missing = []
    details = []
    for unit in args.units:
        figures = unit_figures(args.synth, unit)
        if figures is None:
            missing.append(unit)
            print("%-14s %s" % (unit, "not synthesized"))
            continue
        flops = sum(figures["flops"].values())
        print("%-14s %9d %10.1f %7d %8.1f %7.2f  %s" % (unit, figures["cells"], figures["area"], flops,
                                                       figures["seconds"] / 60, figures["memory"],
                                                       figures["tree"]))
        for position, value in enumerate((figures["cells"], figures["area"], flops, figures["seconds"])):
            totals[position] += value
        largest = ", ".join("%s %d" % item for item in figures["flops"].most_common(args.arrays))
        macros = ", ".join("%d %s" % (count, cell) for cell, count in sorted(figures["macros"].items()))
        boxes = ", ".join(sorted(figures["boxes"]))
        details.append("%s: macros %s; largest flip-flop arrays %s%s" % (
            unit, macros or "none", largest or "none", "; black boxes " + boxes if boxes else ""))
    print("%-14s %9d %10.1f %7d %8.1f" % ("total", totals[0], totals[1], totals[2], totals[3] / 60))
    print("\n" + "\n".join(details))
    if missing:
        fail("synth: no netlist of %s" % " ".join(missing))


def dependencies(args):
    """Make rules from each unit netlist to the files of the modules below it, black boxes left out."""
    root = os.path.dirname(args.deps)
    with open(args.deps) as handle:
        paths = [os.path.join(root, line.strip()) for line in handle if line.strip().endswith(".v")]
    modules = {os.path.basename(path)[:-2]: path for path in paths}
    include_dir = os.path.join(root, "include")
    texts = {}

    def text(path):
        if path not in texts:
            with open(path) as handle:
                texts[path] = handle.read()
        return texts[path]

    def includes(path, found):
        for name in INCLUDE.findall(text(path)):
            header = os.path.join(include_dir, name)
            if header not in found:
                found.add(header)
                includes(header, found)

    for target in args.units:
        unit, _, boxes = target.partition(":")
        boxes = set(boxes.split(",")) if boxes else set()
        files, pending = set(), [unit]
        while pending:
            module = pending.pop()
            if module in boxes or module not in modules or modules[module] in files:
                continue
            files.add(modules[module])
            pending.extend(INSTANTIATION.findall(text(modules[module])))
        headers = set()
        for path in files:
            includes(path, headers)
        print("%s: %s" % (args.netlist % {"unit": unit}, " ".join(sorted(files) + sorted(headers))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", nargs="?", help="folder of the reports of syn/timing.tcl")
    parser.add_argument("--worst", type=int, default=20, help="endpoints to list")
    parser.add_argument("--stale", metavar="FILE", help="units whose netlists are out of date")
    parser.add_argument("--synth", metavar="FOLDER", help="list the synthesis figures of the units in FOLDER")
    parser.add_argument("--arrays", type=int, default=3, help="flip-flop arrays to list per unit")
    parser.add_argument("--deps", metavar="LIST", help="print the dependencies of the units from file list LIST")
    parser.add_argument("--netlist", default="%(unit)s.v", help="netlist of a unit, with --deps")
    parser.add_argument("units", nargs="*", help="units, with --synth, or UNIT:BOX,BOX with --deps")
    args = parser.parse_args()
    if args.deps:
        if args.reports:
            args.units.insert(0, args.reports)
        dependencies(args)
    elif args.synth:
        if args.reports:
            args.units.insert(0, args.reports)
        synth(args)
    elif args.reports:
        timing(args)
    else:
        parser.error("give a reports folder or --synth")


if __name__ == "__main__":
    main()
