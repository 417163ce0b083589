# =============================================================================
# synth_groups.py : unit groups that time every link between units
# =============================================================================
# python3 tools/synth_groups.py GLUE SYNTH_DIR BUDGET_MB UNIT.. > GROUPS
#
# GLUE is the top's netlist with every unit a black box. Two units are linked
# where an output of one reaches an input of the other, directly or through
# the top's gates; the top's registers count as a unit named top, which is in
# every group. The linked pairs are packed into groups whose unit netlists
# stay under BUDGET_MB together, and each group is written as one line of
# unit names. A unit that has no link gets a group of its own. For each unit
# a box.v is written beside its netlist: the module with its ports alone, at
# the widths of SYNTH_DIR/UNIT/ports.json, which stands for the unit in the
# groups that leave it out.

import json
import re
import sys
from pathlib import Path

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}
HEADER = re.compile(r"^  (\\\S+|\S+) (?:#\(.*\) )?(\\\S+ |\S+) \($")
CONNECT = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def nets_of(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    nets = []
    for item in expression.split(", "):
        item = item.strip()
        if item and not re.match(r"^\d+'[bhd]", item):
            nets.append(item)
    return nets


def read_glue(path, units):
    """Instances of the top module: (kind, name, {pin: [nets]})."""
    instances = []
    current = None
    with open(path) as text:
        for line in text:
            if current is None:
                header = HEADER.match(line.rstrip("\n"))
                if header and not line.startswith("  wire") and not line.startswith("  input") \
                        and not line.startswith("  output"):
                    current = (header.group(1), header.group(2).strip(), {})
                continue
            if line.strip() == ");":
                instances.append(current)
                current = None
                continue
            connect = CONNECT.match(line.rstrip("\n"))
            if connect:
                current[2][connect.group(1)] = nets_of(connect.group(2))
    return instances


def main():
    glue, synth_dir, budget_mb = sys.argv[1], Path(sys.argv[2]), float(sys.argv[3])
    units = sys.argv[4:]
    directions = {}
    for unit in units:
        ports = json.loads((synth_dir / unit / "ports.json").read_text())["modules"][unit]["ports"]
        directions[unit] = {name: port["direction"] for name, port in ports.items()}
        lines = [f"module {unit}({', '.join(ports)});"]
        for name, port in ports.items():
            width = len(port["bits"])
            lines.append(f"  {port['direction']} " + (f"[{width - 1}:0] " if width > 1 else "") + f"{name};")
        lines.append("endmodule")
        (synth_dir / unit / "box.v").write_text("\n".join(lines) + "\n")

    # drivers and readers of each net: a unit, the top's registers, or a gate
    drivers, readers, gates = {}, {}, {}
    for kind, name, pins in read_glue(glue, units):
        if kind in directions:
            for pin, nets in pins.items():
                side = drivers if directions[kind].get(pin) == "output" else readers
                for net in nets:
                    if side is drivers:
                        drivers[net] = kind
                    else:
                        readers.setdefault(net, []).append(kind)
        elif "CLK" in pins:
            for pin, nets in pins.items():
                for net in nets:
                    if pin in OUTPUT_PINS:
                        drivers[net] = "top"
                    elif pin != "CLK":
                        readers.setdefault(net, []).append("top")
        else:
            outputs = [net for pin, nets in pins.items() if pin in OUTPUT_PINS for net in nets]
            inputs = [net for pin, nets in pins.items() if pin not in OUTPUT_PINS for net in nets]
            for net in outputs:
                gates[net] = inputs

    # the unit or register behind each net, through the top's gates
    def sources(net, seen):
        if net in drivers:
            return {drivers[net]}
        found = set()
        for source in gates.get(net, []):
            if source not in seen:
                seen.add(source)
                found |= sources(source, seen)
        return found

    links = set()
    for net, kinds in readers.items():
        for source in sources(net, {net}):
            for kind in kinds:
                if source != kind:
                    links.add(tuple(sorted((source, kind))))

    size = {unit: (synth_dir / unit / "netlist.v").stat().st_size / 1e6 for unit in units}
    pairs = sorted((tuple(u for u in link if u != "top") for link in links),
                   key=lambda pair: -sum(size[u] for u in pair))
    groups = []
    for pair in pairs:
        if any(set(pair) <= group for group in groups):
            continue
        best = None
        for group in groups:
            grown = group | set(pair)
            if sum(size[u] for u in grown) <= budget_mb:
                added = sum(size[u] for u in grown - group)
                if best is None or added < best[0]:
                    best = (added, group)
        if best is None:
            groups.append(set(pair))
        else:
            best[1].update(pair)
    for unit in units:
        if not any(unit in group for group in groups):
            groups.append({unit})

    for group in groups:
        print(" ".join(unit for unit in units if unit in group))
    links_text = ", ".join("-".join(link) for link in sorted(links))
    print(f"{len(links)} links in {len(groups)} groups: {links_text}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
