#!/usr/bin/env python3
"""Write the k-induction miter harness of an original and a mutated unit from its flattened netlist."""
import json
import os
import re
import sys

netlist_json, top, unit, rules_path, mutant, out_path = sys.argv[1:7]
FF_TYPES = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe", "$dffsr",
            "$dffsre")

# Read the ports, registers and memories of the flattened original copy
module = json.load(open(netlist_json))["modules"][top]
ports = [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]
inputs = [(name, width) for name, direction, width in ports if direction == "input"]
outputs = [(name, width) for name, direction, width in ports if direction == "output"]
if not any(name == "rst_n" for name, _ in inputs):
    sys.exit("miter: %s has no rst_n input" % unit)

# Collect the rules of this mutant for this module
related = set()
qualified = {}
includes = []
for line in open(rules_path):
    fields = line.rstrip("\n").split("\t")
    if line.startswith("#") or len(fields) < 5 or fields[0] != mutant or fields[1] != unit:
        continue
    if fields[2] == "relate":
        related.add(fields[3])
    elif fields[2] == "qualify":
        qualified[fields[3]] = fields[4]
    elif fields[2] == "include":
        includes.append(os.path.join(os.path.dirname(rules_path), fields[4]))
    elif fields[2] in ("param", "assume", "replace"):
        continue
    else:
        sys.exit("miter: unknown rule kind %s" % fields[2])


def reference(name):
    # Name a flattened signal inside a copy, escaped where it holds dots or brackets
    name = name[1:] if name.startswith("\\") else name
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\%s " % name


# Find the register bits, then cover them with the public wires that they make up
ff_bits = set()
for cell in module["cells"].values():
    if cell["type"] in FF_TYPES:
        ff_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    elif cell["type"].startswith(("$dff", "$_DFF", "$_SDFF", "$_ALDFF", "$_DLATCH", "$dlatch", "$sr", "$_SR")):
        sys.exit("miter: unexpected register cell %s" % cell["type"])
covered = set()
for name, info in module["netnames"].items():
    if name.lstrip("\\") in related:
        covered.update(bit for bit in info["bits"] if isinstance(bit, int))
registers = []
candidates = [(name, info["bits"]) for name, info in module["netnames"].items() if not name.startswith("$")]
candidates.sort(key=lambda item: (item[0].count("."), item[0]))
for name, bits in candidates:
    if all(isinstance(bit, int) and bit in ff_bits for bit in bits) and not set(bits) <= covered:
        registers.append(name)
        covered.update(bits)
left = ff_bits - covered
if left:
    sys.exit("miter: %d register bits have no public wire of their own" % len(left))

memories = []
for cell in module["cells"].values():
    if cell["type"].startswith("$mem"):
        name = cell["parameters"]["MEMID"].lstrip("\\")
        size, offset = (int(value, 2) if isinstance(value, str) else value
                        for value in (cell["parameters"]["SIZE"], cell["parameters"]["OFFSET"]))
        if name not in related:
            memories.append((name, offset, size))


def vector(width):
    return "[%d:0] " % (width - 1) if width > 1 else ""


lines = ["// Induction miter of %s and its mutant %s" % (unit, mutant), "", "module miter_top ("]
lines.append(",\n".join("    input wire %s%s" % (vector(width), name) for name, width in inputs))
lines += [");", ""]

# Hold reset in the first cycle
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

# Compare the outputs and every register pair in every step, the initial state included
lines.append("  always @(*) begin")
for name, _ in outputs:
    if name in qualified:
        expression = re.sub(r"\b(%s)\b" % "|".join(n for n, _ in outputs), r"gold_\1", qualified[name])
        lines.append("    if (%s) assert (gold_%s == gate_%s);" % (expression, name, name))
    else:
        lines.append("    assert (gold_%s == gate_%s);" % (name, name))
for name in registers:
    lines.append("    assert (u_gold.%s == u_gate.%s);" % (reference(name), reference(name)))
for name, offset, size in memories:
    for word in range(offset, offset + size):
        lines.append("    assert (u_gold.%s[%d] == u_gate.%s[%d]);" % (reference(name), word, reference(name), word))
lines += ["  end", ""]

# Add the invariants of the registers that may differ
for path in includes:
    lines.append(open(path).read().rstrip("\n"))
    lines.append("")
lines += ["endmodule", ""]
open(out_path, "w").write("\n".join(lines))
print("miter: %s, %d inputs, %d outputs, %d registers, %d memories, %d related, %d invariant files" %
      (unit, len(inputs), len(outputs), len(registers), len(memories), len(related), len(includes)))
