#!/usr/bin/env python3
"""usage: unit_cells.py NETLIST TOP LIBERTY..."""

import collections
import gzip
import re
import sys

UNITS = ("ore", "rob", "ibc", "txp", "rxu", "dll", "lpm", "csr")


def read_liberty(paths):
    outputs = {}
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        with opener(path, "rt") as lib:
            for line in lib:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell and cell not in areas:
                    areas[cell] = float(match.group(1))
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs, areas


def unit_of(name):
    if name.startswith("\\"):
        name = name[1:]
    parts = name.split(".")
    if len(parts) < 2:
        return None
    if parts[0] != "u_core":
        return "top"
    for part in parts[1:-1]:
        if part.startswith("u_"):
            unit = part[2:]
            return unit if unit in UNITS else "core"
    return "core"


def split_nets(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    nets = []
    pattern = r"(\d+'[bh][0-9a-fA-FxzXZ]+|\\\S+\s*(\[\d+\])?|[\w$]+(\[\d+\])?)"
    for item in re.finditer(pattern, expression):
        nets.append(re.sub(r"\s+", "", item.group(1)))
    return nets


def read_netlist(path, top):
    cells = []
    in_top = False
    header = re.compile(r"^\s*(\w+)\s+(\\\S+|\S+)\s*\($")
    connection = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
    current = None
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as netlist:
        for line in netlist:
            if line.startswith("module "):
                in_top = line.split()[1].split("(")[0] == top
                continue
            if not in_top:
                continue
            if current is None:
                match = header.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current = (match.group(1), match.group(2), [])
                continue
            if line.strip() == ");":
                cells.append(current)
                current = None
                continue
            match = connection.match(line)
            if match:
                current[2].append((match.group(1), split_nets(match.group(2))))
    return cells


def main():
    netlist_path, top = sys.argv[1], sys.argv[2]
    outputs, areas = read_liberty(sys.argv[3:])
    cells = read_netlist(netlist_path, top)

    unit = [None] * len(cells)
    driver = {}
    loads = collections.defaultdict(list)
    drives = [[] for _ in cells]
    unknown_types = set()
    for index, (cell_type, name, pins) in enumerate(cells):
        if cell_type not in outputs:
            unknown_types.add(cell_type)
        unit[index] = unit_of(name)
        for pin, nets in pins:
            for net in nets:
                if pin in outputs.get(cell_type, ()):
                    driver[net] = index
                    drives[index].append(net)
                else:
                    loads[net].append(index)
    for index in range(len(cells)):
        if unit[index] is None:
            named = [unit_of(net) for net in drives[index] if unit_of(net)]
            if named:
                unit[index] = collections.Counter(named).most_common(1)[0][0]

    # flops and macros keep their instance names through a flat synthesis, but gates are renamed.
    # a gate joins the unit of the net it drives if that is named, else the unit of most of its
    # loads, else that of most of its drivers, so the split of the gates is an estimate.
    inputs = [[driver[net] for pin, nets in pins if pin not in outputs.get(cell_type, ())
               for net in nets if net in driver] for cell_type, _, pins in cells]
    fanout = [[load for net in drives[index] for load in loads[net]] for index in range(len(cells))]
    for sources, sinks in ((fanout, inputs), (inputs, fanout)):
        work = collections.deque(index for index in range(len(cells)) if unit[index] is None)
        while work:
            index = work.popleft()
            if unit[index] is not None:
                continue
            votes = [unit[other] for other in sources[index] if unit[other] is not None]
            if votes:
                unit[index] = collections.Counter(votes).most_common(1)[0][0]
                work.extend(other for other in sinks[index] if unit[other] is None)

    count = collections.Counter()
    area = collections.Counter()
    exact = collections.Counter()
    for index, (cell_type, name, _) in enumerate(cells):
        label = unit[index] or "unattributed"
        count[label] += 1
        area[label] += areas.get(cell_type, 0.0)
        if unit_of(name):
            exact[label] += 1
    if unknown_types:
        print("cells without Liberty:", " ".join(sorted(unknown_types)))
    print(f"{'unit':<14} {'cells':>9} {'named':>9} {'area um2':>12}")
    for label in list(UNITS) + ["core", "top", "unattributed"]:
        if count[label]:
            print(f"{label:<14} {count[label]:>9} {exact[label]:>9} {area[label]:>12.1f}")
    print(f"{'total':<14} {len(cells):>9} {sum(exact.values()):>9} {sum(area.values()):>12.1f}")
    return 1 if unknown_types else 0


if __name__ == "__main__":
    sys.exit(main())
