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
invariants = []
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
    elif fields[2] == "invariant":
        invariants.append(fields[4])
    elif fields[2] in ("param", "relate", "include", "replace", "build", "start"):
        continue
    else:
        sys.exit("miter: unknown rule kind %s" % fields[2])


def vector(width):
    return "[%d:0] " % (width - 1) if width > 1 else ""


# Registers exposed as outputs carry hierarchical names, which become escaped identifiers at
# the ports and plain wire names inside the harness
plain = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
local = {}
for index, (name, _) in enumerate(outputs):
    local[name] = name if plain.match(name) else "x%d_%s" % (index, re.sub(r"\W", "_", name))


def port(name):
    return name if plain.match(name) else "\\%s " % name


def gold(expression):
    # Name the original copy's outputs in an expression, and the mutant's where gate_ is written
    token = re.compile(r"(?<![\w.$])(gate_)?([A-Za-z_][\w$]*(?:\.[A-Za-z_][\w$]*)*)((?:\[\d+\])?)")

    def rename(match):
        copy = "gate_" if match.group(1) else "gold_"
        name = match.group(2) + match.group(3)
        if name in local:
            return copy + local[name]
        if match.group(2) in local:
            return copy + local[match.group(2)] + match.group(3)
        return match.group(0)

    return token.sub(rename, expression)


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
    lines.append("  wire %sgold_%s;" % (vector(width), local[name]))
    lines.append("  wire %sgate_%s;" % (vector(width), local[name]))
lines.append("")

for copy in ("gold", "gate"):
    connections = []
    for name, _ in inputs:
        connections.append("      .%s(%s)" % (name, "unit_rst_n" if name == "rst_n" else name))
    for name, _ in outputs:
        connections.append("      .%s(%s_%s)" % (port(name), copy, local[name]))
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
        lines.append("      if (%s) assert (gold_%s == gate_%s);" % (gold(qualified[name]), local[name], local[name]))
    else:
        lines.append("      assert (gold_%s == gate_%s);" % (local[name], local[name]))
for expression in invariants:
    lines.append("      assert (%s);" % gold(expression))
lines += ["    end", "  end", "", "endmodule", ""]
open(out_path, "w").write("\n".join(lines))
print("miter: %s, %d inputs, %d outputs, %d qualified, %d assumptions, %d invariants" %
      (unit, len(inputs), len(outputs), len(qualified), len(assumptions), len(invariants)))
