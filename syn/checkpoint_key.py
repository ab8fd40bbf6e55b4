#!/usr/bin/env python3
"""Print a Yosys checkpoint without the parts that depend on the rest of the design"""

import re
import sys

# Auto-generated names carry a design-wide counter, so renumber them in order
# of appearance, and drop source locations, the directories of the sources
# named in auto-generated names, and the counter itself.
numbers = {}


def renumber(match):
    return "$%d" % numbers.setdefault(match.group(0), len(numbers))


with open(sys.argv[1]) as checkpoint:
    for line in checkpoint:
        if line.startswith("autoidx") or "attribute \\src" in line:
            continue
        line = re.sub(r"/[^\s$:]*/([\w.]+\.s?vh?:)", r"\1", line)
        sys.stdout.write(re.sub(r"\$\d+(?!\d)", renumber, line))
