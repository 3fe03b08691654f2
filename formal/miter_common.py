#!/usr/bin/env python3
"""Ports, miter rules and Verilog pieces shared by the miter harness generators."""
import json
import os
import re
import sys

PLAIN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
KINDS = ("param", "qualify", "assume", "invariant", "relate", "include", "replace", "build", "start")


class Rules:
    """The rules of one mutant for one module, from formal/miter_rules.tsv."""

    def __init__(self, path, mutant, module, kinds, tool, outputs=None):
        self.params = []
        self.qualified = {}
        self.assumptions = []
        self.invariants = []
        self.relations = []
        self.includes = []
        self.replaced = {}
        self.built = {}
        self.zero_start = False
        for line in open(path):
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or len(fields) < 5 or fields[0] != mutant or fields[1] != module:
                continue
            kind, name, expression = fields[2:5]
            if kind not in kinds or (kind == "start" and expression != "zero"):
                sys.exit("%s: unknown rule kind %s" % (tool, kind))
            if kind == "qualify" and outputs is not None and name not in dict(outputs):
                sys.exit("%s: %s has no output %s" % (tool, module, name))

            # Sort each rule by its kind
            if kind == "param":
                self.params.append((name, expression))
            elif kind == "qualify":
                self.qualified[name] = expression
            elif kind == "assume":
                self.assumptions.append(expression)
            elif kind == "invariant":
                self.invariants.append(expression)
            elif kind == "relate":
                self.relations.append((name.split(","), expression))
            elif kind == "include":
                self.includes.append(os.path.join(os.path.dirname(path), expression))
            elif kind == "replace":
                self.replaced[name] = expression.split()
            elif kind == "build":
                self.built[name] = expression
            elif kind == "start":
                self.zero_start = True

    @property
    def related(self):
        return {name for names, _ in self.relations for name in names}


def read_ports(path, top, unit, tool):
    """Return a module of a Yosys JSON netlist with its inputs and outputs as (name, width)."""
    module = json.load(open(path))["modules"][top]
    ports = [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    if not any(name == "rst_n" for name, _ in inputs):
        sys.exit("%s: %s has no rst_n input" % (tool, unit))
    return module, inputs, outputs


def vector(width):
    return "[%d:0] " % (width - 1) if width > 1 else ""


def escape(name):
    # Write a hierarchical or bracketed Yosys name as an escaped identifier
    name = name[1:] if name.startswith("\\") else name
    return name if PLAIN.fullmatch(name) else "\\%s " % name


def header(title, declared):
    return [title, "", "module miter_top (", ",\n".join(declared), ");", ""]


def input_ports(inputs):
    return ["    input wire %s%s" % (vector(width), name) for name, width in inputs]


def held_reset():
    # Hold reset in the first cycle, so both copies leave the same reset state
    return [
        "  reg started = 1'b0;",
        "",
        "  always @(posedge clk) started <= 1'b1;",
        "",
        "  wire unit_rst_n = rst_n && started;",
        "",
    ]


def output_wires(outputs, local=lambda name: name):
    lines = []
    for name, width in outputs:
        lines.append("  wire %sgold_%s;" % (vector(width), local(name)))
        lines.append("  wire %sgate_%s;" % (vector(width), local(name)))
    return lines + [""]


def instance(copy, connections):
    return ["  %s_unit u_%s (" % (copy, copy), ",\n".join(connections), "  );", ""]


def copies(inputs, outputs, local=lambda name: name, port=lambda name: name):
    """Both copies with reset held in the first cycle and every output on its own wire."""
    lines = []
    for copy in ("gold", "gate"):
        connections = ["      .%s(%s)" % (name, "unit_rst_n" if name == "rst_n" else name) for name, _ in inputs]
        connections += ["      .%s(%s_%s)" % (port(name), copy, local(name)) for name, _ in outputs]
        lines += instance(copy, connections)
    return lines


def write(path, lines):
    open(path, "w").write("\n".join(lines))


# Give the shell the param and replace rules, and compare the ports of two copies
def main(command, *arguments):
    if command == "chparam":
        path, mutant, module = arguments
        for name, value in Rules(path, mutant, module, KINDS, "prove").params:
            print("chparam -set %s %s %s" % (name, value, module))
    elif command == "replace":
        path, mutant, module = arguments[:3]
        replaced = Rules(path, mutant, module, KINDS, "prove").replaced
        for source in arguments[3:]:
            for part in replaced.get(os.path.relpath(source), [os.path.relpath(source)]):
                print(os.path.abspath(part))
    elif command == "same-ports":
        widths = [{name: len(port["bits"]) for name, port in json.load(open(path))["modules"][top]["ports"].items()}
                  for path, top in zip(arguments, ("gold_unit", "gate_unit"))]
        return 0 if widths[0] == widths[1] else 1
    else:
        sys.exit("usage: miter_common.py chparam|replace|same-ports ...")
    return 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
