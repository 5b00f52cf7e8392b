#!/usr/bin/env python3
"""Count the cells and registers of each top-level unit in a flat netlist"""

import argparse
import collections
import re
import sys

CELL = re.compile(r"^\s+([A-Za-z][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
PIN = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\)\s*,?\s*$")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "CO", "S"}
REGISTER_TYPES = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF|ICG)")


def unit_of(name):
    """Return the top-level instance of a hierarchical cell name, or None."""
    name = name.lstrip("\\")
    if "." not in name:
        return None
    return name.split(".", 1)[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", type=int, default=5, help="units to list")
    args = parser.parse_args()

    # Read every cell with its input and output nets
    cells = []
    driver = {}
    current = None
    with open(args.netlist) as netlist:
        for line in netlist:
            match = CELL.match(line)
            if match and not line.lstrip().startswith(("module", "input", "output", "wire")):
                current = {"type": match.group(1), "name": match.group(2), "inputs": []}
                cells.append(current)
                continue
            if current is None:
                continue
            match = PIN.match(line)
            if match:
                pin, net = match.group(1), match.group(2).strip()
                if pin in OUTPUT_PINS:
                    driver[net] = len(cells) - 1
                else:
                    current["inputs"].append(net)
            if line.strip() == ");":
                current = None
    if not cells:
        sys.exit(f"unit_size: no cells read from {args.netlist}")
    print(f"unit_size: {len(cells)} cells read")

    # Registers and macros belong to the unit in their name
    owner = [None] * len(cells)
    registers = collections.Counter()
    queue = collections.deque()
    for index, cell in enumerate(cells):
        unit = unit_of(cell["name"])
        if unit is not None:
            owner[index] = unit
            if REGISTER_TYPES.match(cell["type"]):
                registers[unit] += 1
            queue.append(index)

    # Give every other cell to the unit of the first register it feeds
    while queue:
        index = queue.popleft()
        for net in cells[index]["inputs"]:
            source = driver.get(net)
            if source is not None and owner[source] is None:
                owner[source] = owner[index]
                queue.append(source)

    totals = collections.Counter(unit for unit in owner if unit is not None)
    unowned = sum(1 for unit in owner if unit is None)
    print(f"{'unit':<16} {'cells':>9} {'registers':>10}")
    for unit, count in totals.most_common(args.top):
        print(f"{unit:<16} {count:>9} {registers[unit]:>10}")
    print(f"{'(top level)':<16} {unowned:>9}")


if __name__ == "__main__":
    main()
