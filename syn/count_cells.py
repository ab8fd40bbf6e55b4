#!/usr/bin/env python3
"""Cell count of a stitched build top"""

import argparse
import collections
import gzip
import re
import sys

MODULE = re.compile(r"module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"  (\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CELL = re.compile(r"^\s*cell\s*\(\s*\"?([^\")\s]+)\"?\s*\)")
AREA = re.compile(r"^\s*area\s*:\s*([-+0-9.eE]+)")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule"}


def read_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as lines:
            for line in lines:
                match = CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = AREA.match(line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


# Count the instances of each module by type, reading each netlist once
def read_module(path, counts):
    module = None
    with open(path, errors="replace") as lines:
        for line in lines:
            if line.startswith("module"):
                match = MODULE.match(line)
                if not match:
                    sys.exit(f"count_cells: unparsed module header in {path}: {line.strip()}")
                module = match.group(1).lstrip("\\")
                if module in counts:
                    sys.exit(f"count_cells: module {module} defined twice")
                counts[module] = collections.Counter()
            elif line.startswith("endmodule"):
                module = None
            elif module is not None and line.endswith("(\n") and line.startswith("  ") and line[2] not in " (":
                match = INSTANCE.match(line)
                if not match or match.group(1) in KEYWORDS:
                    sys.exit(f"count_cells: unparsed line in {path}: {line.strip()}")
                counts[module][match.group(1).lstrip("\\")] += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlists", nargs="+", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--output", required=True, help="pattern with {label}")
    parser.add_argument("units", nargs="+", help="label:module")
    args = parser.parse_args()

    counts = {}
    for path in args.netlists:
        read_module(path, counts)
    areas = read_areas(args.liberty)

    # Sum through the hierarchy
    totals = {}

    def total(module, trail=()):
        if module in totals:
            return totals[module]
        if module in trail:
            sys.exit(f"count_cells: {module} instantiates itself")
        result = collections.Counter(counts[module])
        for child, number in counts[module].items():
            if child in counts:
                for cell, inner in total(child, trail + (module,)).items():
                    result[cell] += number * inner
        totals[module] = result
        return result

    for unit in args.units:
        label, module = unit.split(":", 1)
        if module not in counts:
            sys.exit(f"count_cells: no netlist of {module}")
        types = total(module)
        leaves = {cell: number for cell, number in types.items() if cell not in counts}
        missing = sorted(cell for cell in leaves if cell not in areas)
        if missing:
            sys.exit(f"count_cells: no area for {', '.join(missing[:5])} under {module}")
        cells = sum(leaves.values())
        flops = sum(number for cell, number in leaves.items() if cell.startswith("DFF"))
        macros = sum(number for cell, number in leaves.items() if cell.startswith(("fakeram", "fakeregfile")))
        area = sum(number * areas[cell] for cell, number in leaves.items())
        with open(args.output.format(label=label), "w") as out:
            print(f"{module} {cells} cells {flops} flip-flops {macros} macros {area:.1f} area", file=out)


if __name__ == "__main__":
    main()
