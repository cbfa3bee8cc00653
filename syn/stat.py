#!/usr/bin/env python3
"""Weigh the word-level cells of one unit per module and per source line."""

import argparse
import collections
import json
import re
import sys

FLOPS = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dffsr", "$dffsre"}
SHIFTS = {"$shiftx", "$shift", "$shr", "$shl", "$sshr", "$sshl"}


def param(cell, name):
    value = cell["parameters"].get(name)
    if value is None:
        return 0
    if isinstance(value, int):
        return value
    try:
        return int(value, 2)
    except ValueError:
        return 0


def variable_ports(cell, side):
    """Ports of a memory whose address is not a constant."""
    ports = param(cell, f"{side}_PORTS")
    address = cell["connections"].get(f"{side}_ADDR", [])
    if ports == 0 or not address:
        return 0
    step = len(address) // ports
    return sum(1 for port in range(ports)
               if any(not isinstance(bit, str) for bit in address[port * step:(port + 1) * step]))


def weight(cell):
    """Bits a cell works on, a rough stand-in for its gate count.

    A multiplexer costs its data bits times its inputs, a memory its bits for
    the storage and again for every port with a variable address, a shift by a constant
    nothing, and other cells their widest port.
    """
    kind = cell["type"]
    width = param(cell, "WIDTH")
    if kind == "$pmux":
        return width * (param(cell, "S_WIDTH") + 1)
    if kind in ("$mux", "$bwmux") or kind in FLOPS:
        return width
    if kind in ("$bmux", "$demux"):
        return width << param(cell, "S_WIDTH")
    if kind == "$mem_v2":
        return width * param(cell, "SIZE") * (1 + variable_ports(cell, "RD") + variable_ports(cell, "WR"))
    if kind in SHIFTS and all(isinstance(bit, str) for bit in cell["connections"].get("B", [])):
        return 0
    if kind in SHIFTS:
        return max(param(cell, "A_WIDTH"), param(cell, "Y_WIDTH"))
    return max(param(cell, "A_WIDTH"), param(cell, "B_WIDTH"), param(cell, "Y_WIDTH"), width, 1)


def source(cell):
    text = cell.get("attributes", {}).get("src", "?")
    first = text.split("|")[0]
    match = re.match(r"(?:.*/)?([^/]+?):(\d+)", first)
    return f"{match.group(1)}:{match.group(2)}" if match else first


def short(name):
    """Module name with the parameters that set it apart."""
    if not name.startswith("$paramod"):
        return name
    parts = name.split("\\")
    params = ",".join(f"{p.split('=')[0]}={int(p.split('=')[1][2:], 2)}" if "='" in p else p for p in parts[2:])
    return f"{parts[1]}({params})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--lines", type=int, default=12, help="heaviest source lines listed per module")
    args = parser.parse_args()

    print(f"stat: reading {args.netlist}", flush=True)
    with open(args.netlist) as handle:
        design = json.load(handle)
    modules = design["modules"]

    # Own weight of each module
    own = {}
    for name, module in modules.items():
        if module.get("attributes", {}).get("blackbox"):
            continue
        cells = 0
        bits = 0
        flop_bits = 0
        lines = collections.Counter()
        children = collections.Counter()
        for cell in module.get("cells", {}).values():
            if cell["type"] in modules:
                children[cell["type"]] += 1
                continue
            cells += 1
            bits += weight(cell)
            if cell["type"] in FLOPS:
                flop_bits += param(cell, "WIDTH")
            lines[source(cell)] += weight(cell)
        own[name] = (cells, bits, flop_bits, lines, children)

    # Instances of each module under the top
    top = next((n for n, m in modules.items() if m.get("attributes", {}).get("top")), None)
    if top is None:
        sys.exit("stat: no top module in the netlist")
    count = collections.Counter()

    def walk(name, times):
        count[name] += times
        for child, number in own[name][4].items():
            if child in own:
                walk(child, times * number)

    walk(top, 1)

    print(f"{'module':40} {'inst':>5} {'cells':>9} {'bits':>11} {'flop bits':>10} {'total bits':>12}")
    grand_cells = 0
    grand_bits = 0
    grand_flops = 0
    for name in sorted(count, key=lambda n: -own[n][1] * count[n]):
        cells, bits, flop_bits, _, _ = own[name]
        grand_cells += cells * count[name]
        grand_bits += bits * count[name]
        grand_flops += flop_bits * count[name]
        print(f"{short(name):40} {count[name]:5} {cells:9} {bits:11} {flop_bits:10} {bits * count[name]:12}")
    print(f"{'all':40} {'':5} {grand_cells:9} {'':11} {grand_flops:10} {grand_bits:12}")

    for name in sorted(count, key=lambda n: -own[n][1] * count[n]):
        print(f"\nheaviest lines of {short(name)}")
        for line, bits in own[name][3].most_common(args.lines):
            print(f"  {line:40} {bits:10}")


if __name__ == "__main__":
    main()
