#!/usr/bin/env python3
"""Check that the glue netlist and the unit netlists of the large build fit together."""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
WIRE = re.compile(r"^\s*(?:wire|reg|input|output|inout)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
INSTANCE = re.compile(r"^\s*(vt_large_\w+)\s+(\\\S+|\w+)\s*\(")
CONNECTION = re.compile(r"^\s*\.(\\\S+|\w+)\s*\((.*)\)\s*,?\s*$")
NAME = re.compile(r"\\\S+|[A-Za-z_][\w$]*")
SELECT = re.compile(r"\s*\[(\d+)(?::(\d+))?\]")
CONSTANT = re.compile(r"(\d+)'[bhdo][0-9a-fA-FxXzZ_]+")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path, wanted=None):
    """Ports of each module in a Yosys netlist: name -> (direction, width)."""
    modules = {}
    ports = None
    with open(path) as netlist:
        for line in netlist:
            start = MODULE.match(line)
            if start:
                name = plain(start.group(1))
                ports = {} if wanted is None or name in wanted else None
                if ports is not None:
                    modules[name] = ports
                continue
            if ports is None:
                continue
            if line.startswith("endmodule"):
                ports = None
                continue
            port = PORT.match(line)
            if port:
                direction, msb, lsb, name = port.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports[plain(name)] = (direction, width)
    return modules


def expression_width(text, wires):
    """Bits of a port connection: a net, a bit or range of one, a constant or a concatenation."""
    text = text.strip()
    if not text:
        return 0
    if text.startswith("{"):
        if not text.endswith("}"):
            raise ValueError(text)
        return sum(expression_width(item, wires) for item in split_items(text[1:-1]))
    constant = CONSTANT.fullmatch(text)
    if constant:
        return int(constant.group(1))
    name = NAME.match(text)
    if not name:
        raise ValueError(text)
    rest = text[name.end():]
    if not rest.strip():
        return wires[plain(name.group(0))]
    select = SELECT.fullmatch(rest)
    if not select:
        raise ValueError(text)
    if select.group(2) is None:
        return 1
    return abs(int(select.group(1)) - int(select.group(2))) + 1


def split_items(text):
    items = []
    depth = 0
    item = ""
    escaped = False
    for char in text:
        # An escaped name runs to the next blank and may contain commas or braces
        if escaped:
            item += char
            escaped = not char.isspace()
            continue
        if char == "\\":
            escaped = True
        elif char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            items.append(item)
            item = ""
            continue
        item += char
    items.append(item)
    return items


def read_instances(path, top):
    """Unit instances of the glue and their connections, with the widths of the glue's nets."""
    wires = {}
    instances = []
    current = None
    inside = False
    with open(path) as netlist:
        for line in netlist:
            start = MODULE.match(line)
            if start:
                inside = plain(start.group(1)) == top
                continue
            if not inside:
                continue
            if current is None:
                wire = WIRE.match(line)
                if wire:
                    msb, lsb, name = wire.groups()
                    wires[plain(name)] = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    continue
                instance = INSTANCE.match(line)
                if instance:
                    current = (instance.group(1), plain(instance.group(2)), {})
                    instances.append(current)
                continue
            if line.strip() == ");":
                current = None
                continue
            connection = CONNECTION.match(line)
            if not connection:
                raise ValueError(f"{path}: can't read the connection '{line.strip()}' of {current[1]}")
            current[2][plain(connection.group(1))] = connection.group(2)
    return wires, instances


def compare_ports(unit, expected, found):
    problems = []
    for name in sorted(expected.keys() - found.keys()):
        problems.append(f"{unit}: port {name} of the RTL is missing from the netlist")
    for name in sorted(found.keys() - expected.keys()):
        problems.append(f"{unit}: port {name} of the netlist is not in the RTL")
    for name in sorted(expected.keys() & found.keys()):
        if expected[name] != found[name]:
            problems.append(f"{unit}: port {name} is {expected[name][0]} [{expected[name][1]}] in the RTL "
                            f"and {found[name][0]} [{found[name][1]}] in the netlist")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", required=True, help="black boxes of the units as elaborated from the RTL")
    parser.add_argument("--elab", required=True, help="elaborated glue, before synthesis")
    parser.add_argument("--glue", required=True, help="synthesized glue netlist")
    parser.add_argument("netlists", nargs="+", metavar="UNIT=NETLIST")
    args = parser.parse_args()

    netlists = dict(entry.split("=", 1) for entry in args.netlists)
    rtl = read_modules(args.rtl)
    problems = []

    # Unit netlists against the RTL's unit ports
    units = {}
    for module, path in netlists.items():
        found = read_modules(path, {module})
        if module not in found:
            problems.append(f"{module}: no module {module} in {path}")
            continue
        if module not in rtl:
            problems.append(f"{module}: no black box {module} in {args.rtl}")
            continue
        units[module] = found[module]
        problems.extend(compare_ports(module, rtl[module], found[module]))

    # An output that the RTL leaves open may stay open, and nothing else
    _, elaborated = read_instances(args.elab, args.top)
    open_outputs = set()
    for module, instance, connections in elaborated:
        for name, (direction, _) in rtl.get(module, {}).items():
            if direction == "output" and not connections.get(name, "").strip():
                open_outputs.add((instance, name))

    # Every instance port connected at the netlist's width
    wires, instances = read_instances(args.glue, args.top)
    counts = {module: 0 for module in netlists}
    for module, instance, connections in instances:
        if module not in netlists:
            problems.append(f"{instance}: {module} has no unit netlist")
            continue
        counts[module] += 1
        ports = units.get(module)
        if ports is None:
            continue
        for name in sorted(ports.keys() - connections.keys()):
            if (instance, name) not in open_outputs:
                problems.append(f"{instance}: port {name} is not connected")
        for name in sorted(connections.keys() - ports.keys()):
            problems.append(f"{instance}: port {name} is not a port of {module}")
        for name in sorted(ports.keys() & connections.keys()):
            try:
                width = expression_width(connections[name], wires)
            except (KeyError, ValueError):
                problems.append(f"{instance}: can't size the connection of port {name}")
                continue
            if width == 0:
                if (instance, name) not in open_outputs:
                    problems.append(f"{instance}: port {name} is not connected")
            elif width != ports[name][1]:
                problems.append(f"{instance}: port {name} has {ports[name][1]} bits and {width} are connected")
    for module, count in counts.items():
        if count == 0:
            problems.append(f"{module}: no instance in {args.glue}")

    print(f"| {'unit netlist':18} | {'instances':>9} | {'ports':>5} | {'port bits':>9} |")
    print(f"|{'-' * 20}|{'-' * 10}:|{'-' * 6}:|{'-' * 10}:|")
    for module in netlists:
        ports = units.get(module, {})
        bits = sum(width for _, width in ports.values())
        print(f"| {module:18} | {counts[module]:9d} | {len(ports):5d} | {bits:9,d} |")

    for instance, name in sorted(open_outputs):
        print(f"open in the RTL: {instance} {name}")

    if problems:
        for problem in problems:
            print(f"top_ports: {problem}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
