#!/usr/bin/env python3
"""Write one checkpoint per kept module, with the kept modules below it as black boxes"""

import re
import sys
from pathlib import Path

design, parts_list, out_dir = sys.argv[1:4]
parts = Path(parts_list).read_text().split()
out = Path(out_dir)
out.mkdir(parents=True, exist_ok=True)

# Cut the design into modules, each with the attributes above it
modules, cells, order = {}, {}, []
attributes = []
name = None
with open(design) as text:
    for line in text:
        if name is None:
            if line.startswith("attribute "):
                attributes.append(line)
            elif line.startswith("module "):
                name = line.split()[1]
                body = attributes + [line]
                attributes = []
                cells[name] = set()
        else:
            body.append(line)
            if line.startswith("  cell "):
                cells[name].add(line.split()[1])
            elif line == "end\n":
                modules[name] = body
                order.append(name)
                name = None

libraries = [m for m in order if any("attribute \\blackbox" in l or "attribute \\whitebox" in l
                                     for l in modules[m][:6]) and m not in map("\\{}".format, parts)]
library_set = set(libraries)
kept = {"\\" + p for p in parts}


# Keep only the port wires of a kept module below the one being written
def stub(module):
    lines = ["attribute \\blackbox 1\n", modules[module][[l.startswith("module ") for l in modules[module]].index(True)]]
    lines += [l for l in modules[module] if re.match(r"  wire .*\b(input|output|inout) \d+ ", l)]
    return lines + ["end\n"]


for part in parts:
    top = "\\" + part
    inner, stubs, seen = [], [], set()
    pending = [top]
    while pending:
        module = pending.pop()
        if module in seen or module not in modules or module in library_set:
            continue
        seen.add(module)
        if module != top and module in kept:
            stubs.append(module)
            continue
        inner.append(module)
        pending.extend(sorted(cells[module]))
    with open(out / f"{part}.il", "w") as checkpoint:
        for module in libraries:
            checkpoint.writelines(modules[module])
        for module in stubs:
            checkpoint.writelines(stub(module))
        for module in reversed(inner):
            checkpoint.writelines(modules[module])
    print(f"split: {part}, {len(inner)} modules, {len(stubs)} kept modules below")
