#!/usr/bin/env python3
"""Reset testbench for a unit netlist"""

import re
import sys

# A payload output is one with a sibling <group>_valid, and it is checked only while that valid
# is high. An output that answers a request with a sibling <group>_ready and no valid of its own
# (a tag handed out with the ready) is checked while that ready is high. Read data with no valid
# of its own answers an access, so it is not checked. These names are control whatever their
# group.
CONTROL = re.compile(r"(valid|ready|_ret|nullify|sop|eop|pslverr)")
RESET_CYCLES = 16
CHECK_CYCLES = 256


def read_ports(netlist, unit):
    """Return the (direction, width, name) of every port of the unit."""
    ports = []
    inside = False
    with open(netlist) as source:
        for line in source:
            if re.match(rf"\s*module\s+{re.escape(unit)}\s*\(", line):
                inside = True
                continue
            if not inside:
                continue
            if re.match(r"\s*endmodule", line):
                break
            match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?\\?([\w$]+)\s*;", line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, width, name))
    if not inside:
        sys.exit(f"reset_tb: module {unit} not found in {netlist}")
    return ports


def qualifier(name, outputs):
    """Return the valid or ready output that qualifies a payload output, if there is one."""
    if CONTROL.search(name):
        return None
    parts = name.split("_")
    for suffixes in (("_valid", "_rvalid"), ("_ready",)):
        for cut in range(len(parts) - 1, 0, -1):
            for suffix in suffixes:
                candidate = "_".join(parts[:cut]) + suffix
                if candidate in outputs and candidate != name:
                    return candidate
    return None


def read_data(name, outputs):
    """Tell whether an output is read data answered to an access, with no valid of its own."""
    return name.endswith("rdata") and qualifier(name, outputs) is None


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: reset_tb.py NETLIST UNIT OUT")
    netlist, unit, out = sys.argv[1:]
    ports = read_ports(netlist, unit)
    names = [name for _, _, name in ports]
    for required in ("clk", "rst_n"):
        if required not in names:
            sys.exit(f"reset_tb: {unit} has no {required} port")
    outputs = {name for direction, _, name in ports if direction == "output"}
    if not outputs:
        sys.exit(f"reset_tb: {unit} has no outputs")

    lines = [f"// Reset check of the {unit} netlist", "", "`timescale 1ns / 10ps", ""]
    lines += ["module tb_reset;", "", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    lines += ["  integer cycle;", "  integer failures = 0;", "  integer checked = 0;", ""]
    lines += ["  always #1.25 clk = ~clk;", ""]

    # Declare the stimulus and the outputs
    for direction, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    for name in sorted(outputs):
        lines.append(f"  reg x_seen_{name} = 1'b0;")
    lines.append("")

    # Instance the netlist
    lines.append(f"  {unit} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", ""]

    # Sample every output after reset
    lines += ["  initial begin", f"    $display(\"reset check {unit}: reset for {RESET_CYCLES} cycles\");"]
    lines += [f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    rst_n <= 1'b1;"]
    lines += [f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin", "      @(negedge clk);"]
    for _, _, name in ports:
        if name not in outputs:
            continue
        valid = qualifier(name, outputs)
        if read_data(name, outputs):
            continue
        condition = f"^{name} === 1'bx"
        if valid:
            condition = f"(|{valid}) === 1'b1 && ({condition})"
        lines.append(f"      if (!x_seen_{name} && ({condition})) begin")
        lines.append(f"        x_seen_{name} = 1'b1;")
        lines.append(
            f"        $display(\"reset check {unit}: {name} unknown %0d cycles after reset: %b\","
            f" cycle, {name});"
        )
        lines.append("      end")
    lines.append("    end")

    # Report each output
    for _, width, name in ports:
        if name not in outputs:
            continue
        valid = qualifier(name, outputs)
        if read_data(name, outputs):
            lines.append(f"    $display(\"reset check {unit}: not checked {name} [{width}] (read data)\");")
            continue
        role = f"payload of {valid}" if valid else "control"
        lines.append("    checked = checked + 1;")
        lines.append(f"    if (x_seen_{name}) failures = failures + 1;")
        lines.append(
            f"    $display(\"reset check {unit}: %s {name} [{width}] ({role})\","
            f" x_seen_{name} ? \"X   \" : \"known\");"
        )
    lines.append(f"    $display(\"reset check {unit}: %0d passed, %0d failed\", checked - failures, failures);")
    lines += ["    $finish;", "  end", "", "endmodule", ""]

    with open(out, "w") as target:
        target.write("\n".join(lines))


if __name__ == "__main__":
    main()
