#!/usr/bin/env python3
"""Write the one-step induction harness of an original and a mutated unit with cut registers."""
import json
import re
import sys

ports_json, cut_json, top, unit, rules_path, mutant, out_path = sys.argv[1:8]
PLAIN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")

# Read the ports of the original copy, then the registers that the cut turned into ports
module = json.load(open(ports_json))["modules"][top]
ports = [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]
inputs = [(name, width) for name, direction, width in ports if direction == "input"]
outputs = [(name, width) for name, direction, width in ports if direction == "output"]
if not any(name == "rst_n" for name, _ in inputs):
    sys.exit("induct: %s has no rst_n input" % unit)

cut = json.load(open(cut_json))["modules"][top]["ports"]
registers = []
used = {name for name, _, _ in ports}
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
extra = [name for name in cut if name not in dict((n, 0) for n, _, _ in ports) and
         not any(name in (r + ".q", r + ".d", r + ".c") for r, _, _ in registers)]
if extra:
    sys.exit("induct: unexpected ports of the cut %s: %s" % (unit, ", ".join(extra[:5])))

# Collect the qualifiers, assumptions and relations of this mutant for this module
qualified = {}
assumptions = []
relations = []
related = set()
built = {}
zero_start = False
for line in open(rules_path):
    fields = line.rstrip("\n").split("\t")
    if line.startswith("#") or len(fields) < 5 or fields[0] != mutant or fields[1] != unit:
        continue
    if fields[2] == "qualify":
        if fields[3] not in dict(outputs):
            sys.exit("induct: %s has no output %s" % (unit, fields[3]))
        qualified[fields[3]] = fields[4]
    elif fields[2] == "assume":
        assumptions.append(fields[4])
    elif fields[2] == "relate":
        related.update(fields[3].split(","))
        relations.append(fields[4])
    elif fields[2] == "build":
        related.add(fields[3])
        built[fields[3]] = fields[4]
    elif fields[2] == "start" and fields[4] == "zero":
        zero_start = True
    elif fields[2] != "param":
        sys.exit("induct: unknown rule kind %s" % fields[2])
missing = related - {plain for _, plain, _ in registers}
if missing:
    sys.exit("induct: %s has no register %s" % (unit, ", ".join(sorted(missing))))

# A register that drives several named nets is cut once per name, so tie every bit whose next
# state comes from the same net to one present bit. Related registers, then internal names, own
# the bits that they share.
port_names = {name for name, _, _ in ports}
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


def vector(width):
    return "[%d:0] " % (width - 1) if width > 1 else ""


def port(name):
    return name if PLAIN.fullmatch(name) else "\\%s " % name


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
lines = ["// One-step induction of %s and its mutant %s" % (unit, mutant), "", "module miter_top ("]
declared = ["    input wire %s%s" % (vector(width), name) for name, width in inputs]
declared.append("    input wire first")
declared += ["    input wire %sgold_%s_state" % (vector(width), plain) for _, plain, width in registers]
declared += ["    input wire %sfree_%s" % (vector(width), plain) for _, plain, width in registers
             if plain in related and plain not in built]
lines.append(",\n".join(declared))
lines += [");", ""]

# A start rule of zero begins both copies with every register at zero, as the plain miter does
for _, plain, width in registers:
    start = "first ? %d'd0 : gold_%s_state" % (width, plain) if zero_start else "gold_%s_state" % plain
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
    connections = ["      .%s(%s)" % (port(name), name) for name, _ in inputs]
    connections += ["      .%s(%s_%s)" % (port(name), copy, name) for name, _ in outputs]
    for register, plain, _ in registers:
        connections.append("      .%s(%s_%s)" % (port(register + ".q"), copy, plain))
        connections.append("      .%s(%s_%s_next)" % (port(register + ".d"), copy, plain))
        if register + ".c" in cut:
            connections.append("      .%s()" % port(register + ".c"))
    lines.append("  %s_unit u_%s (" % (copy, copy))
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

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
open(out_path, "w").write("\n".join(lines))
print("induct: %s, %d inputs, %d outputs, %d qualified, %d assumptions, %d registers (%d only aliases), %d related" %
      (unit, len(inputs), len(outputs), len(qualified), len(assumptions), len(registers), len(aliases), len(related)))
