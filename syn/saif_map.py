#!/usr/bin/env python3
"""usage: saif_map.py RTL_SAIF SCOPE CYCLES NETLIST TOP CLOCK_PS OUT_SAIF LIBERTY..."""

import re
import sys

from unit_cells import read_liberty, read_netlist


# rtl bit activities below the scope, keyed by their flat netlist name ("u_core.u_ibc.state_r[3]"),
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
    rtl_path, scope, expected, netlist_path, top, clock_ps, out_path = sys.argv[1:8]
    outputs, _ = read_liberty(sys.argv[8:])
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

    cells = read_netlist(netlist_path, top)
    driver = {}
    flops = 0
    for cell_type, name, pins in cells:
        is_flop = cell_type.startswith(("DFF", "SDF", "DHL", "DLL", "ASYNC"))
        flops += is_flop
        for pin, nets in pins:
            if pin not in outputs.get(cell_type, ()):
                continue
            for bit, net in enumerate(reversed(nets)):
                label = f"{pin}[{bit}]" if len(nets) > 1 else pin
                driver[net.lstrip("\\")] = (name.lstrip("\\"), label, is_flop)

    ports = set()
    with open(netlist_path) as netlist:
        in_top = False
        for line in netlist:
            if line.startswith("module "):
                in_top = line.split()[1].split("(")[0] == top
            elif in_top and re.match(r"\s*(input|output)\b", line):
                ports.add(line.split()[-1].rstrip(";").lstrip("\\"))
            elif in_top and line.startswith("endmodule"):
                break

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
        for (cell, pin), (activity, _) in sorted(annotated.items()):
            out.write(f"  (INSTANCE {escape(cell)} (NET {entry(pin, activity)}))\n")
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
