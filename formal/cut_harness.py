#!/usr/bin/env python3
"""Write the one-step induction harness of an original and a mutated unit with cut registers."""
import json
import re
import sys

from miter_common import PLAIN, Rules, escape, header, input_ports, instance, read_ports, vector, write

ports_json, cut_json, top, unit, rules_path, mutant, out_path = sys.argv[1:8]

# Read the ports of the original copy, then the registers that the cut turned into ports
_, inputs, outputs = read_ports(ports_json, top, unit, "induct")
port_names = {name for name, _ in inputs + outputs}
cut = json.load(open(cut_json))["modules"][top]["ports"]
registers = []
used = set(port_names)
for name, info in sorted(cut.items()):
    if not name.endswith(".q") or info["direction"] != "input":
        continue
    register = name[:-2]
    if register + ".d" not in cut:
        sys.exit("induct: register %s of %s has no next state" % (register, unit))
    plain = register if PLAIN.fullmatch(register) else re.sub(r"\W", "_", register)
    while plain in used:
        plain += "_"
    used.add(plain)
    registers.append((register, plain, len(info["bits"])))
extra = [name for name in cut if name not in port_names and
         not any(name in (r + ".q", r + ".d", r + ".c") for r, _, _ in registers)]
if extra:
    sys.exit("induct: unexpected ports of the cut %s: %s" % (unit, ", ".join(extra[:5])))

# Collect the qualifiers, assumptions and relations of this mutant for this module
rules = Rules(rules_path, mutant, unit, ("qualify", "assume", "relate", "build", "start", "param"), "induct", outputs)
qualified, assumptions, built = rules.qualified, rules.assumptions, rules.built
relations = [expression for _, expression in rules.relations]
related = rules.related | set(built)
missing = related - {plain for _, plain, _ in registers}
if missing:
    sys.exit("induct: %s has no register %s" % (unit, ", ".join(sorted(missing))))

# A register that drives several named nets is cut once per name, so tie every bit whose next
# state comes from the same net to one present bit. Related registers, then internal names, own
# the bits that they share.
registers.sort(key=lambda entry: (entry[1] not in related, entry[0] in port_names, entry[0]))
owner = {}
sources = {}
for register, plain, width in registers:
    sources[plain] = []
    for index, bit in enumerate(cut[register + ".d"]["bits"]):
        if isinstance(bit, int) and bit in owner:
            sources[plain].append(owner[bit])
        else:
            sources[plain].append((plain, index))
            if isinstance(bit, int):
                owner[bit] = (plain, index)
aliases = {plain for plain, bits in sources.items() if all(source[0] != plain for source in bits)}
if aliases & related:
    sys.exit("induct: related registers %s share their bits" % ", ".join(sorted(aliases & related)))
for plain, bits in sources.items():
    if plain not in aliases and any(source[0] != plain and source[0] in related for source in bits):
        sys.exit("induct: register %s shares only part of its bits with a related register" % plain)
widths = {plain: width for _, plain, width in registers}


def present(copy, plain):
    # Name the present value of a register, built from the bits that own it. Two registers
    # with one next-state net are only equal after the first clock, so they are tied after it.
    bits = sources[plain]
    if all(source == (plain, index) for index, source in enumerate(bits)):
        return "%s_%s_own" % (copy, plain)
    tied = ", ".join("%s_%s_own%s" % (copy, owner, "[%d]" % index if widths[owner] > 1 else "")
                     for owner, index in reversed(bits))
    return "first ? %s_%s_own : {%s}" % (copy, plain, tied)


def gold(expression):
    # Name the original copy's outputs in an expression
    for name, _ in outputs:
        expression = re.sub(r"\b%s\b" % name, "gold_" + name, expression)
    return expression


def following(expression):
    # Move a relation from the present registers to their next state
    for _, plain, _ in registers:
        expression = re.sub(r"\b(gold|gate)_%s\b" % plain, r"\1_%s_next" % plain, expression)
    return expression


# The present state is free, shared by both copies for every register that has no relation. In
# the first cycle, reset is held and both copies share the whole state.
declared = input_ports(inputs)
declared.append("    input wire first")
declared += ["    input wire %sgold_%s_state" % (vector(width), plain) for _, plain, width in registers]
declared += ["    input wire %sfree_%s" % (vector(width), plain) for _, plain, width in registers
             if plain in related and plain not in built]
lines = header("// One-step induction of %s and its mutant %s" % (unit, mutant), declared)

# A start rule of zero begins both copies with every register at zero, as the plain miter does
for _, plain, width in registers:
    start = "first ? %d'd0 : gold_%s_state" % (width, plain) if rules.zero_start else "gold_%s_state" % plain
    lines.append("  wire %sgold_%s_own = %s;" % (vector(width), plain, start))
for _, plain, width in registers:
    lines.append("  wire %sgold_%s = %s;" % (vector(width), plain, present("gold", plain)))

# A build rule gives the mutated copy's register as a function of the original copy's registers
for _, plain, width in registers:
    if plain in built:
        lines.append("  wire %sgate_%s_own = first ? gold_%s_own : %s;" % (vector(width), plain, plain, built[plain]))
    elif plain in related:
        lines.append("  wire %sgate_%s_own = first ? gold_%s_own : free_%s;" % (vector(width), plain, plain, plain))
    else:
        lines.append("  wire %sgate_%s_own = gold_%s_own;" % (vector(width), plain, plain))
for _, plain, width in registers:
    lines.append("  wire %sgate_%s = %s;" % (vector(width), plain, present("gate", plain)))
lines.append("")
for name, width in outputs:
    lines.append("  wire %sgold_%s;" % (vector(width), name))
    lines.append("  wire %sgate_%s;" % (vector(width), name))
for _, plain, width in registers:
    lines.append("  wire %sgold_%s_next;" % (vector(width), plain))
    lines.append("  wire %sgate_%s_next;" % (vector(width), plain))
lines.append("")

for copy in ("gold", "gate"):
    connections = ["      .%s(%s)" % (escape(name), name) for name, _ in inputs]
    connections += ["      .%s(%s_%s)" % (escape(name), copy, name) for name, _ in outputs]
    for register, plain, _ in registers:
        connections.append("      .%s(%s_%s)" % (escape(register + ".q"), copy, plain))
        connections.append("      .%s(%s_%s_next)" % (escape(register + ".d"), copy, plain))
        if register + ".c" in cut:
            connections.append("      .%s()" % escape(register + ".c"))
    lines += instance(copy, connections)

# Assume the relations now, or reset in the first cycle, and assert equal outputs after the
# first cycle, equal next registers, and the relations in the next cycle
lines.append("  always @(*) begin")
for expression in assumptions:
    lines.append("    assume (%s);" % gold(expression))
lines.append("    if (first) begin")
lines.append("      assume (!rst_n);")
lines.append("    end else begin")
for expression in relations:
    lines.append("      assume (%s);" % expression)
for name, _ in outputs:
    if name in qualified:
        lines.append("      if (%s) assert (gold_%s == gate_%s);" % (gold(qualified[name]), name, name))
    else:
        lines.append("      assert (gold_%s == gate_%s);" % (name, name))
lines.append("    end")
for _, plain, _ in registers:
    if plain not in related and plain not in aliases:
        lines.append("    assert (gold_%s_next == gate_%s_next);" % (plain, plain))
for expression in relations:
    lines.append("    assert (%s);" % following(expression))
for plain, expression in sorted(built.items()):
    lines.append("    assert (gate_%s_next == %s);" % (plain, following(expression)))
lines += ["  end", "", "endmodule", ""]
write(out_path, lines)
print("induct: %s, %d inputs, %d outputs, %d qualified, %d assumptions, %d registers (%d only aliases), %d related" %
      (unit, len(inputs), len(outputs), len(qualified), len(assumptions), len(registers), len(aliases), len(related)))
