#!/usr/bin/env python3
"""Write the miter harness of an original and a mutated unit from their port list."""
import re
import sys

from miter_common import KINDS, Rules, copies, escape, header, held_reset, input_ports, output_wires, read_ports, write

ports_json, top, unit, rules_path, mutant, out_path = sys.argv[1:7]
_, inputs, outputs = read_ports(ports_json, top, unit, "miter")
rules = Rules(rules_path, mutant, unit, KINDS, "miter", outputs)

# Registers exposed as outputs carry hierarchical names, which become escaped identifiers at
# the ports and plain wire names inside the harness
plain = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
local = {}
for index, (name, _) in enumerate(outputs):
    local[name] = name if plain.match(name) else "x%d_%s" % (index, re.sub(r"\W", "_", name))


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


lines = header("// Miter of %s and its mutant %s" % (unit, mutant), input_ports(inputs))
lines += held_reset() + output_wires(outputs, local.get) + copies(inputs, outputs, local.get, escape)

# Restrict the inputs, then compare every output in every cycle after the first
lines.append("  always @(*) begin")
for expression in rules.assumptions:
    lines.append("    assume (%s);" % gold(expression))
lines.append("    if (started) begin")
for name, _ in outputs:
    if name in rules.qualified:
        lines.append("      if (%s) assert (gold_%s == gate_%s);" %
                     (gold(rules.qualified[name]), local[name], local[name]))
    else:
        lines.append("      assert (gold_%s == gate_%s);" % (local[name], local[name]))
for expression in rules.invariants:
    lines.append("      assert (%s);" % gold(expression))
lines += ["    end", "  end", "", "endmodule", ""]
write(out_path, lines)
print("miter: %s, %d inputs, %d outputs, %d qualified, %d assumptions, %d invariants" %
      (unit, len(inputs), len(outputs), len(rules.qualified), len(rules.assumptions), len(rules.invariants)))
