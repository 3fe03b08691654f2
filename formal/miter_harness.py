#!/usr/bin/env python3
"""Write the miter harness of an original and a mutated unit from their port list."""
import json
import re
import sys

ports_json, top, unit, rules_path, mutant, out_path = sys.argv[1:7]

# Read the ports of the original copy
module = json.load(open(ports_json))["modules"][top]
ports = [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]
inputs = [(name, width) for name, direction, width in ports if direction == "input"]
outputs = [(name, width) for name, direction, width in ports if direction == "output"]
if not any(name == "rst_n" for name, _ in inputs):
    sys.exit("miter: %s has no rst_n input" % unit)

# Collect the qualifiers and assumptions of this mutant for this module
qualified = {}
assumptions = []
for line in open(rules_path):
    fields = line.rstrip("\n").split("\t")
    if line.startswith("#") or len(fields) < 5 or fields[0] != mutant or fields[1] != unit:
        continue
    if fields[2] == "qualify":
        if fields[3] not in dict(outputs):
            sys.exit("miter: %s has no output %s" % (unit, fields[3]))
        qualified[fields[3]] = fields[4]
    elif fields[2] == "assume":
        assumptions.append(fields[4])
    elif fields[2] in ("param", "relate", "build", "start"):
        continue
    else:
        sys.exit("miter: unknown rule kind %s" % fields[2])


def vector(width):
    return "[%d:0] " % (width - 1) if width > 1 else ""


def gold(expression):
    # Name the original copy's outputs in an expression
    for name, _ in outputs:
        expression = re.sub(r"\b%s\b" % name, "gold_" + name, expression)
    return expression


lines = ["// Miter of %s and its mutant %s" % (unit, mutant), "", "module miter_top ("]
lines.append(",\n".join("    input wire %s%s" % (vector(width), name) for name, width in inputs))
lines += [");", ""]

# Hold reset in the first cycle, so both copies leave the same reset state
lines += [
    "  reg started = 1'b0;",
    "",
    "  always @(posedge clk) started <= 1'b1;",
    "",
    "  wire unit_rst_n = rst_n && started;",
    "",
]
for name, width in outputs:
    lines.append("  wire %sgold_%s;" % (vector(width), name))
    lines.append("  wire %sgate_%s;" % (vector(width), name))
lines.append("")

for copy in ("gold", "gate"):
    connections = []
    for name, _ in inputs:
        connections.append("      .%s(%s)" % (name, "unit_rst_n" if name == "rst_n" else name))
    for name, _ in outputs:
        connections.append("      .%s(%s_%s)" % (name, copy, name))
    lines.append("  %s_unit u_%s (" % (copy, copy))
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

# Restrict the inputs, then compare every output in every cycle after the first
lines.append("  always @(*) begin")
for expression in assumptions:
    lines.append("    assume (%s);" % gold(expression))
lines.append("    if (started) begin")
for name, _ in outputs:
    if name in qualified:
        lines.append("      if (%s) assert (gold_%s == gate_%s);" % (gold(qualified[name]), name, name))
    else:
        lines.append("      assert (gold_%s == gate_%s);" % (name, name))
lines += ["    end", "  end", "", "endmodule", ""]
open(out_path, "w").write("\n".join(lines))
print("miter: %s, %d inputs, %d outputs, %d qualified, %d assumptions" % (unit, len(inputs), len(outputs), len(qualified),
                                                                     len(assumptions)))
