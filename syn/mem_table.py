#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_MIN_BITS = 4096
MODULE_IL = re.compile(r"^module \\(\S+)$")
CELL_IL = re.compile(r"^  cell \$mem_v2 \\(\S+)$")
PARAM_IL = re.compile(r"^    parameter \\(SIZE|WIDTH) (\d+)$")
MODULE_V = re.compile(r"^module \\?(?:ant_([a-z]+))?[^ (]*")
MACRO_V = re.compile(r"^\s*\\?((?:fakeram7|fakeregfile)_(\d+)x(\d+))\S*\s+\S+\s*\($")


def unit_of(module):
    match = re.search(r"ant_top\.u_([a-z]+)", module)
    return match[1] if match else None


def read_arrays(dump):
    """Arrays behind the RAM wrappers that go to macros, as {unit: {(depth, width): count}}."""
    arrays = defaultdict(lambda: defaultdict(int))
    module = cell = None
    params = {}
    for line in Path(dump).read_text().splitlines():
        if match := MODULE_IL.match(line):
            module, cell = match[1], None
        elif match := CELL_IL.match(line):
            cell, params = match[1], {}
        elif cell and (match := PARAM_IL.match(line)):
            params[match[1]] = int(match[2])
            if len(params) == 2 and module.startswith("ant_ram_") and cell == "g_array.ram_array":
                bits = params["SIZE"] * params["WIDTH"]
                if bits > MACRO_MIN_BITS:
                    arrays[unit_of(module)][(params["SIZE"], params["WIDTH"])] += 1
    if not arrays:
        sys.exit(f"{dump}: no RAM wrapper arrays found")
    return arrays


def read_macros(netlist):
    """Macro instances of a synthesized netlist, as {unit: {macro: (depth, width, count)}}."""
    macros = defaultdict(dict)
    unit = None
    for line in Path(netlist).read_text().splitlines():
        if match := MODULE_V.match(line):
            unit = unit_of(line) or match[1]
        elif match := MACRO_V.match(line):
            name, depth, width = match[1], int(match[2]), int(match[3])
            count = macros[unit].get(name, (depth, width, 0))[2] + 1
            macros[unit][name] = (depth, width, count)
    return macros


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: mem_table.py ARRAY_DUMP NETLIST...")
    arrays = read_arrays(sys.argv[1])
    macros = {}
    for netlist in sys.argv[2:]:
        for unit, found in read_macros(netlist).items():
            macros.setdefault(unit, (netlist, found))

    print("| Unit | Arrays over 4,096 bits | Bits used | Macros | Bits placed | Used | Netlist |")
    print("| --- | --- | ---: | --- | ---: | ---: | --- |")
    total_used = total_placed = 0
    failed = False
    for unit in sorted(arrays):
        shapes = arrays[unit]
        used = sum(d * w * n for (d, w), n in shapes.items())
        if unit not in macros:
            print(f"| {unit} | | {used:,} | no netlist | | | |")
            failed = True
            continue
        netlist, found = macros[unit]
        placed = sum(d * w * n for d, w, n in found.values())
        shape_text = ", ".join(f"{n} x {d}x{w}" for (d, w), n in sorted(shapes.items()))
        macro_text = ", ".join(f"{n} x {name}" for name, (d, w, n) in sorted(found.items()))
        print(f"| {unit} | {shape_text} | {used:,} | {macro_text} | {placed:,} "
              f"| {100.0 * used / placed:.0f}% | {netlist} |")
        total_used += used
        total_placed += placed
    if total_placed:
        print(f"| total | | {total_used:,} | | {total_placed:,} "
              f"| {100.0 * total_used / total_placed:.0f}% | |")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
