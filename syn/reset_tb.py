#!/usr/bin/env python3
"""Writes the reset-from-X bench of the top module of a netlist."""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(\[\s*\d+\s*:\s*\d+\s*\]\s*)?([A-Za-z_]\w*)\s*;")


def read_ports(netlist, top):
    ports = []
    inside = False
    header = re.compile(r"^\s*module\s+\\?" + re.escape(top) + r"\s*[(;]")
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = header.match(line) is not None
                continue
            if line.strip().startswith("endmodule"):
                return ports
            match = PORT.match(line)
            if match:
                ports.append((match.group(1), (match.group(2) or "").replace(" ", ""), match.group(3)))
    sys.exit(f"reset_tb: no module {top} in {netlist}")


def bits(width):
    if not width:
        return 1
    msb, lsb = (int(end) for end in width.strip("[]").split(":"))
    return abs(msb - lsb) + 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--high", default="", help="inputs held at one, the others are held at zero")
    parser.add_argument("--payload", default="", help="outputs left out of the check")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    widths = {name: bits(width) for _, width, name in ports}
    high = args.high.split()
    payload = {}
    for item in args.payload.split():
        name, _, field = item.partition("[")
        low, high_bit = 0, widths.get(name, 1) - 1
        if field:
            high_bit, low = (int(end) for end in field.rstrip("]").split(":"))
        payload.setdefault(name, set()).update(range(low, high_bit + 1))
    for name in ["clk", "rst_n"] + high + list(payload):
        if name not in widths:
            sys.exit(f"reset_tb: {args.top} has no port {name}")

    inputs = [(width, name) for kind, width, name in ports
              if kind == "input" and name not in ("clk", "rst_n")]
    outputs = [(width, name) for kind, width, name in ports if kind == "output"]

    # Checked outputs, and the checked bit ranges of partly checked ones
    control = []
    for width, name in outputs:
        left_out = payload.get(name, set())
        if not left_out:
            control.append((name, widths[name]))
            continue
        kept = [bit for bit in range(widths[name]) if bit not in left_out]
        while kept:
            low = kept.pop(0)
            high_bit = low
            while kept and kept[0] == high_bit + 1:
                high_bit = kept.pop(0)
            control.append((f"{name}[{high_bit}:{low}]", high_bit - low + 1))
    if not control:
        sys.exit(f"reset_tb: {args.top} has no control output to check")
    control_width = sum(width for _, width in control)
    control_names = [name for name, _ in control]

    lines = ["// Reset bench of the " + args.top + " netlist, written by syn/reset_tb.py",
             "`timescale 1ns / 1ps", "", "module kgl_reset_tb;", "",
             "  logic clk;", "  logic rst_n;"]
    for width, name in inputs:
        value = "'1" if name in high else "'0"
        lines.append(f"  logic {width + ' ' if width else ''}{name} = {value};")
    for width, name in outputs:
        lines.append(f"  wire {width + ' ' if width else ''}{name};")

    lines += ["", f"  {args.top} u_dut ("]
    connections = [f"      .{name}({name})" for _, _, name in ports]
    lines.append(",\n".join(connections))
    lines += ["  );", "",
              "  kgl_reset_check #(",
              f"      .NAME(\"{args.top}\"),",
              f"      .WIDTH({control_width})",
              "  ) u_check (",
              "      .clk    (clk),",
              "      .rst_n  (rst_n),",
              f"      .control({{{', '.join(control_names)}}})",
              "  );", "",
              "  // Names of the unknown outputs, just after each check",
              "  always @(negedge clk) begin",
              "    #0.05;",
              "    if (u_check.checking) begin"]
    for name in control_names:
        lines.append(f"      if ($isunknown({name})) $display(\"  unknown {name}\");")
    lines += ["    end", "  end", "", "endmodule", ""]

    with open(args.output, "w") as bench:
        bench.write("\n".join(lines))


if __name__ == "__main__":
    main()
