# =============================================================================
# join_ports.py : unit netlist ports against the top's instance of the unit
# =============================================================================
# python3 tools/join_ports.py UNIT NETLIST PORTS_JSON
#
# PORTS_JSON is written by gatesyn ports for the unit's RTL at the parameters
# that the top gives its instance. Every port must be in the netlist, in the
# same direction and width, and the netlist may have no other.

import json
import re
import sys


def netlist_ports(path, unit):
    ports = {}
    inside = False
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                inside = re.match(r"module (\w+)\b", line).group(1) == unit
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                break
            match = re.match(r"\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*(\w+)\s*;", line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports[name] = (direction, width)
            elif ports and line.strip():
                # the declarations of the ports come first
                break
    return ports


def main():
    unit, netlist, ports_json = sys.argv[1:4]
    with open(ports_json) as text:
        rtl = json.load(text)["modules"][unit]["ports"]
    expected = {name: (port["direction"], len(port["bits"])) for name, port in rtl.items()}
    found = netlist_ports(netlist, unit)
    if not found:
        print(f"{unit}: no module {unit} with ports in {netlist}")
        return 1
    errors = []
    for name, want in sorted(expected.items()):
        got = found.get(name)
        if got != want:
            errors.append(f"{name}: top expects {want[0]} of {want[1]} bits, netlist has {got}")
    for name in sorted(set(found) - set(expected)):
        errors.append(f"{name}: in the netlist only")
    for line in errors[:10]:
        print(f"{unit}: {line}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
