#!/usr/bin/env python3
"""Line and branch coverage of every RTL unit, per build, from Verilator data"""

import collections
import glob
import os
import sys

TARGET = 90.0
LARGE = {"BUILD=large", "BUILD=400", "BUILD_NAME=large", "NUM_SEG=8"}
SMALL = {"BUILD=small", "BUILD=100", "BUILD_NAME=small", "NUM_SEG=2"}


def builds_of(args):
    """Return the builds a test's arguments exercise"""
    words = set(args.split())
    if words & LARGE:
        return ["large"]
    if words & SMALL:
        return ["small"]
    return ["large", "small"]


def line_set(text):
    """Expand a Verilator line list such as 4,8-10"""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Yield (file, line, column, kind, lines, count) for every line point"""
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '") or "\x01t\x02line" not in text:
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields.get("o", "block"),
                   line_set(fields.get("S", fields["l"])), int(count))


def read_waivers(path):
    """Return {(build, file, line): reason}"""
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) != 4 or not parts[3].strip():
                print(f"coverage: FAIL: waiver line without build, file, line and reason: {text.strip()}")
                sys.exit(1)
            build, name, line, reason = parts
            for each in (["large", "small"] if build == "both" else [build]):
                waivers[(each, name, int(line))] = reason
    return waivers


def main():
    if len(sys.argv) != 3:
        print("usage: coverage_report.py DATA_DIR WAIVERS")
        return 2
    data, waiver_path = sys.argv[1:]
    waivers = read_waivers(waiver_path)
    points = collections.defaultdict(int)
    spans = {}
    files = glob.glob(os.path.join(data, "*.dat"))
    if not files:
        print("coverage: FAIL: no coverage data")
        return 1
    for path in files:
        test = os.path.basename(path).split(".")[0]
        args_path = os.path.join(data, test + ".args")
        args = open(args_path).read().split("\t", 1)[-1] if os.path.exists(args_path) else ""
        for name, line, column, kind, lines, count in read_points(path):
            if "/rtl/" not in name:
                continue
            name = "rtl/" + name.split("/rtl/")[-1]
            for build in builds_of(args):
                key = (build, name, line, column, kind)
                points[key] += count
                spans[key] = lines

    # Sum points into lines and branches per unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    used = set()
    for build in ("large", "small"):
        lines_hit = collections.defaultdict(dict)
        for (each, name, line, column, kind), count in points.items():
            if each != build:
                continue
            waived = any((build, name, number) in waivers for number in spans[(each, name, line, column, kind)] | {line})
            if waived:
                used.update((build, name, number) for number in spans[(each, name, line, column, kind)] | {line})
                continue
            for number in spans[(each, name, line, column, kind)]:
                lines_hit[name][number] = lines_hit[name].get(number, False) or count > 0
            if kind != "block":
                row = table[(name, build)]
                row[2] += 1
                row[3] += count > 0
                if count == 0:
                    missed[(name, build)].append(f"{kind} at line {line}")
        for name, lines in lines_hit.items():
            row = table[(name, build)]
            row[0] = len(lines)
            row[1] = sum(lines.values())
            missed[(name, build)] += [f"line {number}" for number, hit in sorted(lines.items()) if not hit]

    below = 0
    print(f"{'unit':36} {'build':6} {'lines':>15} {'branches':>15}")
    for (name, build), (lines, lines_hit, branches, branches_hit) in sorted(table.items()):
        line_pct = 100.0 * lines_hit / lines if lines else 100.0
        branch_pct = 100.0 * branches_hit / branches if branches else 100.0
        flag = ""
        if line_pct < TARGET or branch_pct < TARGET:
            flag = " below target"
            below += 1
        print(f"{name:36} {build:6} {lines_hit:5}/{lines:<5} {line_pct:5.1f}% "
              f"{branches_hit:5}/{branches:<5} {branch_pct:5.1f}%{flag}")
    for (name, build), items in sorted(missed.items()):
        if items:
            print(f"missed {name} {build}: {', '.join(items[:40])}{' ...' if len(items) > 40 else ''}")
    for key, reason in sorted(waivers.items()):
        state = "used" if key in used else "unused"
        print(f"waived {key[1]} {key[0]} line {key[2]} ({state}): {reason}")
    print(f"coverage: {len(table) - below} units at or above {TARGET:.0f}%, {below} below")
    return 0 if below == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
