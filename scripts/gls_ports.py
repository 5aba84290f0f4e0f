#!/usr/bin/env python3
"""Port bindings of a synthesized netlist for dv/gls/chd_gls_reset_tb.v: one reg per input,
one wire per output, the instance, and a check of every control output."""
import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*\(")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(\[\d+:\d+\]\s*)?\\?([\w$]+)\s*;")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--control", required=True, help="regular expression of control output names")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    control = re.compile(args.control)

    ports = []
    inside = False
    with open(args.netlist) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                if inside:
                    break
                inside = match.group(1) == args.top
                continue
            match = PORT.match(line) if inside else None
            if match:
                ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
    if not ports:
        print("FAILED gls: no module %s with ports in %s" % (args.top, args.netlist))
        return 1
    names = [name for _, _, name in ports]
    if "clk" not in names or "rst_n" not in names:
        print("FAILED gls: %s has no clk or rst_n port" % args.top)
        return 1

    lines = []
    for direction, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append("  %s %s%s;" % (kind, width + " " if width else "", name))
    lines.append("")
    lines.append("  %s u_dut (" % args.top)
    lines.append(",\n".join("      .%s(%s)" % (name, name) for name in names))
    lines.append("  );")
    lines.append("")
    lines.append("  task hold_inputs_idle;")
    lines.append("    begin")
    for direction, _, name in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append("      %s = 0;" % name)
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    checked = [name for direction, _, name in ports if direction == "output" and control.search(name)]
    if not checked:
        print("FAILED gls: no output of %s matches %s" % (args.top, args.control))
        return 1
    lines.append("  task check_control_outputs;")
    lines.append("    begin")
    for name in checked:
        lines.append("      check_known(\"%s\", ^%s);" % (name, name))
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  localparam integer CONTROL_OUTPUTS = %d;" % len(checked))
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
