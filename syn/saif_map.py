#!/usr/bin/env python3
"""usage: saif_map.py RTL_SAIF SCOPE CYCLES TOP CLOCK_PS OUT_SAIF NETLISTS LIBERTY..."""

import gzip
import re
import sys


def read_liberty(paths):
    outputs = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        with opener(path, "rt") as lib:
            for line in lib:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs


def split_nets(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    pattern = r"(\d+'[bh][0-9a-fA-FxzXZ]+|\\\S+\s*(\[\d+\])?|[\w$]+(\[\d+\])?)"
    return [re.sub(r"\s+", "", item.group(1)).lstrip("\\")
            for item in re.finditer(pattern, expression)]


# cells and ports of every module in the yosys netlists, one connection per line
def read_netlists(paths):
    modules = {}
    header = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\S+)\s*\($")
    connection = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
    for path in paths:
        cells = ports = current = None
        with open(path) as netlist:
            for line in netlist:
                if line.startswith("module "):
                    cells, ports = [], set()
                    modules[line.split()[1].split("(")[0].lstrip("\\")] = (cells, ports)
                    continue
                if cells is None:
                    continue
                if current is None:
                    if re.match(r"\s*(input|output)\b", line):
                        ports.add(line.split()[-1].rstrip(";").lstrip("\\"))
                        continue
                    match = header.match(line)
                    if match and match.group(1) not in ("module", "input", "output", "wire"):
                        current = (match.group(1).lstrip("\\"), match.group(2).lstrip("\\"), [])
                    continue
                if line.strip() == ");":
                    cells.append(current)
                    current = None
                    continue
                match = connection.match(line)
                if match:
                    current[2].append((match.group(1), split_nets(match.group(2))))
    return modules


# rtl bit activities below the scope, keyed by their path ("u_core.u_ibc.state_r[3]"),
# from the one-net-per-line layout that Verilator writes
def collect(path, scope):
    found = {}
    stack = []
    entry = re.compile(r"\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)\)")
    with open(path) as saif:
        for line in saif:
            text = line.strip()
            if text.startswith("(INSTANCE"):
                stack.append(text.split(None, 1)[1].replace("\\", ""))
            elif text == "(NET":
                stack.append(None)
            elif text == ")":
                if stack:
                    stack.pop()
            else:
                match = entry.match(text)
                if not match or stack[:len(scope)] != scope:
                    continue
                prefix = ".".join(stack[len(scope):-1])
                name = re.sub(r"\((\d+)\)", r"[\1]", match.group(1).replace("\\", ""))
                found[f"{prefix}.{name}" if prefix else name] = {
                    "T1": int(match.group(3)), "TC": int(match.group(4))}
    return found


def escape(name):
    return name.replace("[", "\\[").replace("]", "\\]")


def main():
    rtl_path, scope, expected, top, clock_ps, out_path, netlist_paths = sys.argv[1:8]
    outputs = read_liberty(sys.argv[8:])
    found = collect(rtl_path, scope.split("/"))
    if not found:
        print(f"no activity under scope {scope} in {rtl_path}")
        return 1

    # Verilator counts the file's duration from time 0 although values are taken from $dumpvars
    # on, so the window is measured on the clock, and a bit that is high when the window opens
    # gets one toggle too many.
    clock = found.get("i_clk")
    if not clock or clock["TC"] < 2:
        print("no toggles on i_clk in the activity file")
        return 1
    cycles = clock["TC"] // 2
    if cycles != int(expected):
        print(f"the activity covers {cycles} cycles, not {expected}")
        return 1
    window = 2 * clock["T1"]
    clock["TC"] = 2 * cycles
    scale = float(clock_ps) * cycles / window
    for activity in found.values():
        if activity["T1"] >= window and activity["TC"] == 1:
            activity["TC"] = 0

    # the driver pin of every net, named by the instance path of its module
    modules = read_netlists(netlist_paths.split())
    if top not in modules:
        print(f"no module {top} in the netlists")
        return 1
    driver = {}
    flops = 0

    def walk(module, path):
        nonlocal flops
        for cell_type, name, pins in modules[module][0]:
            if cell_type in modules:
                walk(cell_type, path + [name])
                continue
            is_flop = cell_type.startswith(("DFF", "SDF", "DHL", "DLL", "ASYNC"))
            flops += is_flop
            for pin, nets in pins:
                if pin not in outputs.get(cell_type, ()):
                    continue
                for bit, net in enumerate(reversed(nets)):
                    label = f"{pin}[{bit}]" if len(nets) > 1 else pin
                    driver[".".join(path + [net])] = (tuple(path + [name]), label, is_flop)

    walk(top, [])
    ports = modules[top][1]

    annotated = {}
    top_nets = {}
    for name, activity in found.items():
        base = name.split("[")[0]
        if base in ports:
            top_nets[name] = activity
        if name in driver:
            annotated.setdefault(driver[name][:2], (activity, driver[name][2]))

    def entry(name, activity):
        total = round(window * scale)
        high = min(round(activity["T1"] * scale), total)
        return (f"({escape(name)} (T0 {total - high}) (T1 {high}) "
                f"(TZ 0) (TX 0) (TB 0) (TC {activity['TC']}))")

    with open(out_path, "w") as out:
        out.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n')
        out.write(f"(TIMESCALE 1 ps)\n(DURATION {round(window * scale)})\n")
        out.write(f"(INSTANCE {top}\n")
        out.write("  (NET\n")
        for name, activity in sorted(top_nets.items()):
            out.write(f"    {entry(name, activity)}\n")
        out.write("  )\n")
        # one scope per level of hierarchy, as the netlist has it
        scope = []
        for (cell, pin), (activity, _) in sorted(annotated.items()):
            common = 0
            while common < min(len(scope), len(cell) - 1) and scope[common] == cell[common]:
                common += 1
            out.write(")" * (len(scope) - common))
            for name in cell[common:-1]:
                out.write(f"  (INSTANCE {escape(name)}\n")
            scope = list(cell[:-1])
            out.write(f"  (INSTANCE {escape(cell[-1])} (NET {entry(pin, activity)}))\n")
        out.write(")" * len(scope))
        out.write(")\n)\n")

    flop_pins = sum(1 for _, is_flop in annotated.values() if is_flop)
    print(f"activity cycles {cycles}")
    print(f"rtl bits {len(found)}")
    print(f"port bits {len(top_nets)}")
    print(f"driver pins {len(annotated)}")
    print(f"flop outputs {flop_pins} of {flops}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
