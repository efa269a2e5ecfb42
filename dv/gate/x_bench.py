#!/usr/bin/env python3
"""Write a testbench that starts a netlist from X and checks its outputs after reset."""

import argparse
import re
import sys
from pathlib import Path

HALF_PERIOD_PS = 1111
CLOCKS = ("clk", "host_clk")
RESET = re.compile(r"rst\w*_n$")


def read_ports(netlist, top):
    text = Path(netlist).read_text()
    match = re.search(r"^module\s+%s\s*\((.*?)\);(.*?)^endmodule" % re.escape(top), text, re.S | re.M)
    if not match:
        sys.exit(f"x_bench: module {top} not found in {netlist}")
    order = [name.strip().lstrip("\\") for name in match.group(1).split(",") if name.strip()]
    ports = {}
    for direction, width, names in re.findall(
            r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);", match.group(2), re.M):
        for name in names.split(","):
            ports[name.strip().lstrip("\\")] = (direction, width)
    missing = [name for name in order if name not in ports]
    if missing:
        sys.exit(f"x_bench: no direction for ports {', '.join(missing)}")
    return [(name, *ports[name]) for name in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--check", default="", help="outputs to check, comma separated (all by default)")
    parser.add_argument("--reset-clocks", type=int, default=16)
    parser.add_argument("--settle-clocks", type=int, default=64)
    parser.add_argument("--check-clocks", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    outputs = [name for name, direction, _ in ports if direction == "output"]
    checked = [name for name in args.check.split(",") if name] or outputs
    unknown = [name for name in checked if name not in outputs]
    if unknown:
        sys.exit(f"x_bench: {args.top} has no outputs {', '.join(unknown)}")
    clocks = [name for name, direction, _ in ports if direction == "input" and name in CLOCKS]
    resets = [name for name, direction, _ in ports if direction == "input" and RESET.search(name)]
    if "clk" not in clocks or not resets:
        sys.exit(f"x_bench: {args.top} needs a clk and an active-low reset")

    lines = ["// Outputs of a netlist after reset from X", "", "`timescale 1ps / 1ps", "",
             f"module tb_x_{args.top};"]

    # Declare every port
    for name, direction, width in ports:
        lines.append(f"  logic {width + ' ' if width else ''}{name};")
    lines.append("  int errors = 0;")
    lines.append("")

    # Connect the netlist
    connections = ",\n".join(f"      .{name}({name})" for name, _, _ in ports)
    lines += [f"  {args.top} u_dut (", connections, "  );", ""]

    # Run the clocks
    for clock in clocks:
        lines += [f"  initial {clock} = 1'b0;", f"  always #{HALF_PERIOD_PS} {clock} = ~{clock};"]
    lines.append("")

    # Check each listed output for X or Z
    lines.append("  task automatic check_outputs(input int clock);")
    for name in checked:
        lines += [f"    if ($isunknown({name})) begin",
                  f"      if (errors < 20) $display(\"tb_x: {name} unknown at clock %0d: %b\", clock, {name});",
                  "      errors++;", "    end"]
    lines += ["  endtask", ""]

    # Hold reset with quiet inputs, release it and check
    lines.append("  initial begin")
    for name, direction, _ in ports:
        if direction == "input" and name not in clocks:
            lines.append(f"    {name} = '0;")
    lines += [f"    $display(\"tb_x: {args.top}, resets {', '.join(resets)}, "
              f"{len(checked)} outputs checked\");",
              f"    repeat ({args.reset_clocks}) @(posedge clk);"]
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines += [f"    repeat ({args.settle_clocks}) @(posedge clk);",
              f"    for (int clock = 0; clock < {args.check_clocks}; clock++) begin",
              "      @(negedge clk);", "      check_outputs(clock);", "    end",
              "    if (errors == 0) begin", "      $display(\"TEST PASSED\");", "    end else begin",
              "      $error(\"tb_x: %0d unknown output samples\", errors);",
              "      $display(\"TEST FAILED\");", "    end", "    $finish;", "  end", "", "endmodule"]
    Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"x_bench: {args.out} checks {len(checked)} outputs of {args.top}")


if __name__ == "__main__":
    main()
