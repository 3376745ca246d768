#!/usr/bin/env python3
"""Per-unit cells, flops, area and macros from a hierarchical Yosys stat report.

Usage: syn/unit_table.py synth_stat.txt
"""
import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (\S+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+([0-9][0-9.E+-]*)\s+(\S+)$")


def unit_of(module):
    if "$" not in module:
        return "top level"
    path = [part for part in module.split("$", 1)[1].split(".") if not part.startswith("g_")]
    for top in ("u_rfc", "u_mc"):
        if top in path and path.index(top) + 1 < len(path):
            return path[path.index(top) + 1]
    return "top level"


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    cells = defaultdict(int)
    flops = defaultdict(int)
    area = defaultdict(float)
    macros = defaultdict(lambda: defaultdict(int))
    macro_area = defaultdict(float)
    module = None
    seen = 0
    with open(sys.argv[1]) as report:
        for line in report:
            line = line.rstrip("\n")
            match = SECTION.match(line)
            if match:
                module = match.group(1)
                seen += module is not None
                continue
            if module is None:
                continue
            if line.endswith(" - submodules") or line.lstrip().startswith("Chip area"):
                module = None
                continue
            match = CELL.match(line)
            if not match or match.group(3) == "cells":
                continue
            count, cell_area, name = int(match.group(1)), float(match.group(2)), match.group(3)
            unit = unit_of(module)
            if name.startswith("fake"):
                macros[unit][name] += count
                macro_area[unit] += cell_area
            else:
                cells[unit] += count
                area[unit] += cell_area
                if name.startswith("DFF"):
                    flops[unit] += count
    if seen == 0 or not cells:
        sys.exit(f"no module sections in {sys.argv[1]}")
    units = sorted(cells, key=lambda unit: (unit == "top level", unit))
    print(".. list-table::\n   :header-rows: 1\n")
    for row in (["Unit", "Cells", "Flops", "Cell area (um2)", "Macros", "Macro area (um2)"],):
        print("   * - " + "\n     - ".join(row))
    totals = [0, 0, 0.0, 0.0]
    for unit in units:
        used = ", ".join(f"{count} x {name}" for name, count in sorted(macros[unit].items()))
        print(f"   * - ``{unit}``\n     - {cells[unit]:,}\n     - {flops[unit]:,}\n"
              f"     - {area[unit]:,.0f}\n     - {used or 'none'}\n     - {macro_area[unit]:,.0f}")
        totals = [totals[0] + cells[unit], totals[1] + flops[unit], totals[2] + area[unit],
                  totals[3] + macro_area[unit]]
    print(f"   * - total\n     - {totals[0]:,}\n     - {totals[1]:,}\n     - {totals[2]:,.0f}\n"
          f"     - \n     - {totals[3]:,.0f}")


if __name__ == "__main__":
    main()
