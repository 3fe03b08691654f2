#!/usr/bin/env python3
"""Side wrapper for a netlist synthesized with SIDE 0"""

import re
import sys

from reset_tb import read_ports


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: side_wrapper.py NETLIST UNIT SIDE_INPUT NETLIST_OUT WRAPPER_OUT")
    netlist, unit, side_input, netlist_out, wrapper_out = sys.argv[1:]
    ports = read_ports(netlist, unit)
    if not any(direction == "input" and name == side_input for direction, _, name in ports):
        sys.exit(f"side_wrapper: {unit} has no input {side_input}")

    # Rename the netlist module, so that the wrapper can take its name
    inner = f"{unit}_side0"
    with open(netlist) as source:
        text = source.read()
    text, count = re.subn(rf"^(\s*module\s+){re.escape(unit)}(\s*\()", rf"\g<1>{inner}\g<2>", text, flags=re.M)
    if count != 1:
        sys.exit(f"side_wrapper: expected one module {unit} in {netlist}, found {count}")
    with open(netlist_out, "w") as target:
        target.write(text)

    # Declare the ports
    lines = [f"// Netlist of {unit} on either side", "", f"module {unit} #(", "    parameter SIDE = 0", ") ("]
    declarations = []
    for direction, width, name in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        declarations.append(f"    {direction} wire {vector}{name}")
    lines.append(",\n".join(declarations))
    lines += [");", ""]

    # Side 1 sees the side input inverted, which is all that SIDE changes in the unit
    connections = []
    for _, _, name in ports:
        signal = f"{name} ^ (SIDE != 0)" if name == side_input else name
        connections.append(f"      .{name}({signal})")
    lines.append(f"  {inner} u_netlist (")
    lines.append(",\n".join(connections))
    lines += ["  );", "", "endmodule", ""]
    with open(wrapper_out, "w") as target:
        target.write("\n".join(lines))


if __name__ == "__main__":
    main()
