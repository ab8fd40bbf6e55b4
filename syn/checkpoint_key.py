#!/usr/bin/env python3
"""Print a Yosys checkpoint without the parts that depend on the rest of the design"""

import re
import sys

# Auto-generated names carry a design-wide counter, which also sets the order
# of the lines, so drop the counter and sort the lines. Source locations and
# the directories of the sources named in auto-generated names go as well.
lines = []
with open(sys.argv[1]) as checkpoint:
    for line in checkpoint:
        if line.startswith("autoidx") or "attribute \\src" in line:
            continue
        line = re.sub(r"/[^\s$:]*/([\w.]+\.s?vh?:)", r"\1", line)
        lines.append(re.sub(r"\$\d+(?!\d)", "$", line))
sys.stdout.writelines(sorted(lines))
