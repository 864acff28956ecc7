#!/usr/bin/env python3
# Reset check of a routed or synthesized netlist

import re
import sys
from pathlib import Path

# Outputs that qualify or pace a transfer, and the status and counts that a neighbour acts on
CONTROL = re.compile(r"(valid|ready|irq|intr|interrupt|doorbell|halt|event|busy|hold|held|restart|fault|error"
                     r"|written|last|credit|active|pending|live|has_job|lock|abort|loading|head|tail|used"
                     r"|count|cfg|ring_status|release_stat|release_acc)_o$")
RESET_CYCLES = 8


def read_ports(netlist, top):
    text = Path(netlist).read_text()
    match = re.search(rf"\bmodule\s+{re.escape(top)}\b(.*?)\bendmodule", text, re.S)
    if not match:
        sys.exit(f"x_start_tb: module {top} not found in {netlist}")
    ports = []
    for declaration in re.finditer(r"^\s*(input|output)\s*(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);",
                                   match.group(1), re.M):
        direction, _, high, low, names = declaration.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        for name in names.split(","):
            ports.append((direction, width, name.strip()))
    return ports


def write_testbench(ports, top, path, check_cycles):
    controls = [(width, name) for direction, width, name in ports
                if direction == "output" and CONTROL.search(name)]
    if not controls:
        sys.exit(f"x_start_tb: {top} has no control output to check")
    names = {name for _, _, name in ports}
    if "clk_i" not in names or "rst_ni" not in names:
        sys.exit(f"x_start_tb: {top} lacks clk_i or rst_ni")

    lines = ["// Reset check of a netlist", "", "`timescale 1ns / 1ps", "",
             "module tb_x_start;", ""]
    for direction, width, name in ports:
        lines.append(f"  logic [{width - 1}:0] {name};")
    lines += ["", "  int errors = 0;", ""]

    # Connect the netlist by name
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", ""]

    # Hold every data input idle at 0
    lines.append("  initial begin")
    for direction, width, name in ports:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append(f"    {name} = '0;")
    lines += ["    clk_i = 1'b0;", "    rst_ni = 1'b0;", "  end", "",
              "  always #1.111 clk_i = ~clk_i;", ""]

    # Check the control outputs after reset
    lines.append("  task automatic check_controls(input int cycle);")
    for width, name in controls:
        lines += [f"    if ($isunknown({name})) begin",
                  f"      $display(\"x_start: cycle %0d, {name} = %b\", cycle, {name});",
                  "      errors++;", "    end"]
    lines += ["  endtask", ""]

    lines += ["  initial begin",
              f"    $display(\"x_start: {top}, {len(controls)} control outputs, reset for "
              f"{RESET_CYCLES} cycles\");",
              f"    repeat ({RESET_CYCLES}) @(posedge clk_i);",
              "    @(negedge clk_i);",
              "    check_controls(0);",
              "    rst_ni = 1'b1;",
              f"    for (int cycle = 1; cycle <= {check_cycles}; cycle++) begin",
              "      @(negedge clk_i);",
              "      check_controls(cycle);",
              "    end",
              "    if (errors != 0) begin",
              "      $error(\"x_start: %0d unknown control values\", errors);",
              "    end else begin",
              f"      $display(\"x_start: PASS, every control output known over {check_cycles} "
              "cycles after reset\");",
              "    end",
              "    $finish;",
              "  end", "", "endmodule", ""]
    Path(path).write_text("\n".join(lines))
    return controls


def main():
    if len(sys.argv) not in (4, 5):
        sys.exit("usage: x_start_tb.py NETLIST TOP TESTBENCH [CYCLES]")
    netlist, top, path = sys.argv[1:4]
    check_cycles = int(sys.argv[4]) if len(sys.argv) == 5 else 32
    controls = write_testbench(read_ports(netlist, top), top, path, check_cycles)
    print(f"x_start_tb: {top}, {len(controls)} control outputs: "
          + " ".join(name for _, name in controls))


if __name__ == "__main__":
    main()
