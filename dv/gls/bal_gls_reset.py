#!/usr/bin/env python3
"""Write a reset bench for one synthesized netlist."""

import re
import sys

RESET_CYCLES = 4
RUN_CYCLES = 16


def ports(netlist):
    text = open(netlist).read()
    modules = re.findall(r"^module\s+(\w+)", text, re.M)
    if len(modules) != 1:
        sys.exit(f"bal_gls_reset: expected one module in {netlist}, found {len(modules)}")
    found = []
    for direction, width, names in re.findall(r"^\s*(input|output)\s+(\[[^\]]+\])?\s*([^;]+);", text, re.M):
        for name in names.split(","):
            found.append((direction, width or "", name.strip()))
    return modules[0], found


def main(netlist, checked_names, bench):
    module, port_list = ports(netlist)
    outputs = {name for direction, _, name in port_list if direction == "output"}
    inputs = {name for direction, _, name in port_list if direction == "input"}
    for required in ("clk", "rst_n"):
        if required not in inputs:
            sys.exit(f"bal_gls_reset: {module} has no input {required}")
    for checked in checked_names:
        if checked.split("[")[0] not in outputs:
            sys.exit(f"bal_gls_reset: {module} has no output {checked}")

    lines = ["`timescale 1ns / 1ps", "", "module bal_gls_reset_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]

    # Hold every other input low, as the units beside it are in reset too
    for direction, width, name in port_list:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"  reg {width} {name} = '0;")
        elif direction == "output":
            lines.append(f"  wire {width} {name};")
    connections = ",\n".join(f"    .{name}({name})" for _, _, name in port_list)
    lines += [f"  {module} dut (", connections, "  );", "", "  always #5 clk = ~clk;", ""]

    # Check the control outputs at every falling edge after the first reset cycle
    lines += ["  integer errors = 0;", "  integer cycle;", "", "  task automatic check(input integer cycle_number);"]
    for checked in checked_names:
        lines += [
            f"    if ($isunknown({checked})) begin",
            f"      $display(\"gls reset: cycle %0d {checked} = %b\", cycle_number, {checked});",
            "      errors = errors + 1;",
            "    end",
        ]
    lines += ["  endtask", ""]

    # Report the other outputs that are still unknown
    lines += ["  task automatic report_others;"]
    for name in sorted(outputs - {checked.split("[")[0] for checked in checked_names}):
        lines.append(f"    if ($isunknown({name})) $display(\"gls reset: unchecked output {name} has unknown bits\");")
    lines += ["  endtask", ""]

    lines += [
        "  initial begin",
        f"    $display(\"gls reset: {module}, {len(checked_names)} control outputs: {' '.join(checked_names)}\");",
        f"    for (cycle = 0; cycle < {RESET_CYCLES + RUN_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk);",
        f"      if (cycle == {RESET_CYCLES}) rst_n = 1'b1;",
        "      if (cycle > 0) check(cycle);",
        "    end",
        "    report_others;",
        "    if (errors == 0) $display(\"gls reset: PASS\");",
        "    else $display(\"gls reset: FAIL, %0d unknown control outputs\", errors);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    open(bench, "w").write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[3:], sys.argv[2])
