#!/usr/bin/env python3
"""Reset testbench for a unit netlist"""

import re
import sys
from pathlib import Path

RESET_CYCLES = 8
IDLE_CYCLES = 24


def ports(netlist, top):
    text = Path(netlist).read_text()
    body = re.search(rf"^module {re.escape(top)}\(.*?\);(.*?)^endmodule", text, re.S | re.M)
    if not body:
        sys.exit(f"netlist_tb: no module {top} in {netlist}")
    found = []
    for direction, msb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\S+);", body.group(1), re.M):
        found.append((direction, int(msb) + 1 if msb else 1, name))
    return found


def main():
    netlist, top, controls = sys.argv[1], sys.argv[2], sys.argv[3].split()
    found = ports(netlist, top)
    names = {name: width for _, width, name in found}
    for name in ["clk", "rst_n"] + controls:
        if name not in names:
            sys.exit(f"netlist_tb: {top} has no port {name}")
    lines = ["// Reset of a unit netlist from unknown values", "", "`timescale 1ns / 1ps", "",
             "module tb;", "", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  integer unknown;", ""]

    # Hold every other input at zero
    for direction, width, name in found:
        if name in ("clk", "rst_n"):
            continue
        if direction == "input":
            lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
        else:
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines += ["", f"  {top} dut (", ",\n".join(f"      .{name}({name})" for _, _, name in found), "  );", "",
              "  always #1 clk = ~clk;", ""]

    # Check the control outputs once reset has been released
    lines += ["  initial begin", f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    #0.2 rst_n = 1'b1;",
              f"    $display(\"reset released after {RESET_CYCLES} cycles\");",
              f"    repeat ({IDLE_CYCLES}) @(posedge clk);", "    #0.2 unknown = 0;"]
    for name in controls:
        lines += [f"    if (^{name} === 1'bx) begin",
                  f"      $display(\"FAIL control output {name} unknown: %b\", {name});",
                  "      unknown = unknown + 1;", "    end else begin",
                  f"      $display(\"known control output {name} = %b\", {name});", "    end"]
    others = [(width, name) for direction, width, name in found if direction == "output" and name not in controls]
    for width, name in others:
        lines.append(f"    if (^{name} === 1'bx) $display(\"data output {name} holds unknown bits\");")
    lines += ["    if (unknown == 0) $display(\"PASS netlist reset: every control output known\");",
              "    else $display(\"FAIL netlist reset: %0d control outputs unknown\", unknown);",
              "    $finish;", "  end", "", "endmodule", ""]
    print("\n".join(lines))


main()
