#!/usr/bin/env python3
"""Cell, flip-flop and macro counts of a module from the statistics of each kept module"""

import re
import sys
from functools import lru_cache

top, stat_files = sys.argv[1], sys.argv[2:]

# Read the local counts of each module, kept modules below it included. A
# module of kept modules only has no area column.
local, area = {}, {}
for path in stat_files:
    module = None
    with open(path) as stat:
        for line in stat:
            header = re.match(r"=== \\?(\S+) ===", line)
            count = re.match(r"\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
            chip = re.match(r"\s*Chip area for module '\\?(\S+)': (\S+)", line)
            if header:
                module = header.group(1)
                local[module] = {}
            elif chip:
                area[chip.group(1)] = float(chip.group(2))
            elif count and module and not count.group(2).endswith(("wires", "bits", "ports", "cells")):
                local[module][count.group(2)] = int(count.group(1))


# Add up the cells of every kept module below, once per instance
@lru_cache(maxsize=None)
def totals(module):
    cells, module_area = {}, area.get(module, 0.0)
    for cell, number in local[module].items():
        if cell in local:
            below, below_area = totals(cell)
            for name, count in below.items():
                cells[name] = cells.get(name, 0) + number * count
            module_area += number * below_area
        else:
            cells[cell] = cells.get(cell, 0) + number
    return cells, module_area


if top not in local:
    sys.exit(f"hier_stat: no statistics of {top}")
cells, chip_area = totals(top)
flops = sum(n for name, n in cells.items() if name.startswith("DFF"))
macros = sum(n for name, n in cells.items() if name.startswith(("fakeram", "fakeregfile")))
print(f"{top} {sum(cells.values())} cells {flops} flip-flops {macros} macros {chip_area:.1f} area")
