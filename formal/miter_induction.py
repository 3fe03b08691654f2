#!/usr/bin/env python3
"""Write the k-induction miter harness of an original and a mutated unit from its flattened netlist."""
import re
import sys

from miter_common import Rules, copies, escape, header, held_reset, input_ports, output_wires, read_ports, write

netlist_json, top, unit, rules_path, mutant, out_path = sys.argv[1:7]
FF_TYPES = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe", "$dffsr",
            "$dffsre")
module, inputs, outputs = read_ports(netlist_json, top, unit, "miter")
rules = Rules(rules_path, mutant, unit, ("relate", "qualify", "include", "param", "assume", "replace"), "miter")
related = rules.related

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

lines = header("// Induction miter of %s and its mutant %s" % (unit, mutant), input_ports(inputs))
lines += held_reset() + output_wires(outputs) + copies(inputs, outputs)

# Compare the outputs and every register pair in every step, the initial state included
lines.append("  always @(*) begin")
for name, _ in outputs:
    if name in rules.qualified:
        expression = re.sub(r"\b(%s)\b" % "|".join(n for n, _ in outputs), r"gold_\1", rules.qualified[name])
        lines.append("    if (%s) assert (gold_%s == gate_%s);" % (expression, name, name))
    else:
        lines.append("    assert (gold_%s == gate_%s);" % (name, name))
for name in registers:
    lines.append("    assert (u_gold.%s == u_gate.%s);" % (escape(name), escape(name)))
for name, offset, size in memories:
    for word in range(offset, offset + size):
        lines.append("    assert (u_gold.%s[%d] == u_gate.%s[%d]);" % (escape(name), word, escape(name), word))
lines += ["  end", ""]

# Add the invariants of the registers that may differ
for path in rules.includes:
    lines.append(open(path).read().rstrip("\n"))
    lines.append("")
lines += ["endmodule", ""]
write(out_path, lines)
print("miter: %s, %d inputs, %d outputs, %d registers, %d memories, %d related, %d invariant files" %
      (unit, len(inputs), len(outputs), len(registers), len(memories), len(related), len(rules.includes)))
