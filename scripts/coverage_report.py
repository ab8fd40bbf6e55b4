#!/usr/bin/env python3
"""Line and branch coverage of every RTL unit, per build, from Verilator data"""

import collections
import glob
import os
import sys

TARGET = 90.0
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILDS = {"large": "rtl/orb_macsec_400g.f", "small": "rtl/orb_macsec_100g.f"}
LARGE = {"BUILD=large", "BUILD=400", "BUILD_NAME=large", "NUM_SEG=8"}
SMALL = {"BUILD=small", "BUILD=100", "BUILD_NAME=small", "NUM_SEG=2"}
WHOLE = 0


def builds_of(args):
    """Return the builds a test's arguments exercise"""
    words = set(args.split())
    if words & LARGE:
        return ["large"]
    if words & SMALL:
        return ["small"]
    return ["large", "small"]


def units_of(filelist):
    """Return the RTL files a build's file list names, following -f"""
    units = []
    with open(os.path.join(ROOT, filelist)) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("-f "):
                units += units_of(text[3:].strip())
            elif text.endswith(".v"):
                units.append(text)
    return units


def has_process(name):
    """Tell whether a unit holds a process or function, which carry the points"""
    with open(os.path.join(ROOT, name)) as handle:
        text = handle.read()
    return "always" in text or "function" in text or "initial" in text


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


def ranges(numbers):
    """Compress sorted line numbers into 4,8-10 form"""
    parts = []
    for number in sorted(numbers):
        if parts and parts[-1][1] == number - 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ",".join(str(low) if low == high else f"{low}-{high}" for low, high in parts)


def read_points(path):
    """Yield (file, line, column, kind, lines, count) for every line and branch point"""
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") not in ("line", "branch"):
                continue
            # Case arms and the arms of if/else-if chains come only as line
            # points, so every line point but a plain block is a branch arm
            kind = fields.get("o", "block")
            branch = fields["t"] == "branch" or kind != "block"
            yield (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, branch,
                   line_set(fields.get("S", "")), int(count))


def resolve(name, start):
    """Return the numbers of the lines of a unit that begin with the given text"""
    with open(os.path.join(ROOT, name)) as handle:
        return [number for number, text in enumerate(handle, 1) if text.strip().startswith(start)]


def read_waivers(path, errors):
    """Return {(build, file, line, kind): reason} and a list of the waivers read

    A waiver names its line by the text that the line begins with, which must
    fit exactly one line of the unit. A line of * stands for a whole unit that
    is not in the build, and an arm such as else names one kind of point on
    that line only."""
    waivers = {}
    listed = []
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) != 5 or not parts[4].strip() or parts[0] not in ("large", "small", "both"):
                errors.append(f"waiver line without build, file, line, arm and reason: {text.strip()}")
                continue
            build, name, start, kind, reason = parts
            kind = "" if kind == "-" else kind
            if start == "*":
                line = WHOLE
            elif not os.path.exists(os.path.join(ROOT, name)):
                errors.append(f"waiver names {name}, which does not exist")
                continue
            else:
                found = resolve(name, start)
                if len(found) != 1:
                    where = f"{len(found)} lines ({', '.join(map(str, found[:6]))})" if found else "no line"
                    errors.append(f"waiver of {name} '{start}' matches {where}, and must match exactly one")
                    continue
                line = found[0]
            listed.append((build, name, line, kind, start))
            for each in (["large", "small"] if build == "both" else [build]):
                waivers[(each, name, line, kind)] = reason
    return waivers, listed


def read_data(data):
    """Return {(build, file, line, column, kind, branch): [count, lines]} and the tests read"""
    points = {}
    tests = []
    for path in sorted(glob.glob(os.path.join(data, "**", "*.dat"), recursive=True)):
        test = os.path.basename(path).split(".")[0]
        args_path = os.path.join(os.path.dirname(path), test + ".args")
        if not os.path.exists(args_path):
            raise SystemExit(f"coverage: FAIL: {path} has no arguments file")
        with open(args_path) as handle:
            args = handle.read().rstrip("\n").split("\t", 1)[-1]
        rtl = 0
        for name, line, column, kind, branch, lines, count in read_points(path):
            # Some testbenches name the RTL from the tree root
            name = "/" + name
            if "/rtl/" not in name:
                continue
            rtl += 1
            name = "rtl/" + name.split("/rtl/")[-1]
            for build in builds_of(args):
                entry = points.setdefault((build, name, line, column, kind, branch), [0, lines])
                entry[0] += count
        tests.append((os.path.basename(os.path.dirname(path)), test, builds_of(args), rtl))
    return points, tests


def waiver_of(build, name, line, kind, lines, waivers):
    """Return the waiver keys that cover a point, or an empty list"""
    if (build, name, line, kind) in waivers:
        return [(build, name, line, kind)]
    keys = [(build, name, number, "") for number in (lines or {line})]
    return keys if all(key in waivers for key in keys) else []


def summarise(build, points, waivers, used, errors):
    """Return {unit: row} and {unit: misses} for one build"""
    by_unit = collections.defaultdict(list)
    for (each, name, line, column, kind, branch), (count, lines) in points.items():
        if each == build:
            by_unit[name].append((line, kind, branch, lines, count))
    rows = {}
    misses = {}
    for name, unit_points in by_unit.items():
        covering = collections.defaultdict(list)
        branches = [0, 0, 0]
        missed_branches = []
        for line, kind, branch, lines, count in unit_points:
            keys = waiver_of(build, name, line, kind, lines, waivers)
            used.update(keys)
            if keys and count:
                errors.append(f"{name} {build}: waived {kind} point at line {line} was hit {count} times")
            for number in lines:
                covering[number].append((bool(keys), count))
            if not branch:
                continue
            if keys:
                branches[2] += 1
            else:
                branches[1] += 1
                branches[0] += count > 0
                if not count:
                    missed_branches.append(f"{kind}@{line}")
        line_counts = [0, 0, 0]
        missed_lines = []
        for number, cover in covering.items():
            if (build, name, number, "") in waivers or all(waived for waived, _ in cover):
                used.add((build, name, number, ""))
                line_counts[2] += 1
                continue
            line_counts[1] += 1
            if any(count for waived, count in cover if not waived):
                line_counts[0] += 1
            else:
                missed_lines.append(number)
        rows[name] = line_counts + branches
        misses[name] = (missed_lines, sorted(missed_branches, key=lambda item: int(item.split("@")[1])))
    return rows, misses


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: coverage_report.py DATA_DIR WAIVERS [REPORT.txt]")
        return 2
    data, waiver_path = sys.argv[1:3]
    errors = []
    if not os.path.exists(waiver_path):
        print(f"coverage: FAIL: no waiver file {waiver_path}")
        return 1
    waivers, listed = read_waivers(waiver_path, errors)
    points, tests = read_data(data)
    if not points:
        for error in errors:
            print(f"coverage: FAIL: {error}")
        print("coverage: FAIL: no coverage data")
        return 1
    out = []
    table = []
    used = set()
    below = 0
    lists = sorted({each[0] for each in tests})
    out.append(f"Merged {len(tests)} coverage files from the lists {', '.join(lists)}")
    for list_name, test, builds, rtl in tests:
        if not rtl:
            errors.append(f"{test} ({list_name}) left a coverage file with no RTL points")

    for build in BUILDS:
        rows, misses = summarise(build, points, waivers, used, errors)
        expected = units_of(BUILDS[build])
        out.append("")
        out.append(f"Build {build}: hit/total over the points that are not waived, "
                   f"waived points counted apart and never as hit, target {TARGET:.0f}%")
        out.append(f"{'unit':30} {'lines':>12} {'%':>6} {'waived':>6}   {'branches':>12} {'%':>6} {'waived':>6}  verdict")
        out.append("-" * 96)
        table += ["", f"Build {build}", "", "| Unit | Lines hit/total | Lines % | Lines waived | "
                  "Branches hit/total | Branches % | Branches waived |", "|---|---|---|---|---|---|---|"]
        unit_below = 0
        unit_empty = 0
        unit_waived = 0
        for name in sorted(set(expected) | set(rows)):
            if name not in rows:
                whole = (build, name, WHOLE, "")
                if whole in waivers:
                    used.add(whole)
                    unit_waived += 1
                    out.append(f"{name[4:]:30} {'not in build':>12}   waived: {waivers[whole]}")
                    table.append(f"| `{name[4:]}` | not in the build | | | | | |")
                elif not has_process(name):
                    out.append(f"{name[4:]:30} {'no points':>12}   only continuous assignments and instances")
                    table.append(f"| `{name[4:]}` | no points | | | | | |")
                    unit_empty += 1
                else:
                    out.append(f"{name[4:]:30} {'no data':>12}   below target")
                    table.append(f"| `{name[4:]}` | no data | | | | | |")
                    unit_below += 1
                continue
            if (build, name, WHOLE, "") in waivers:
                errors.append(f"{name} {build}: waived as not in the build, but has coverage points")
            lines_hit, lines, lines_waived, branches_hit, branches, branches_waived = rows[name]
            line_pct = percent(lines_hit, lines)
            branch_pct = percent(branches_hit, branches)
            verdict = "ok"
            if line_pct < TARGET or branch_pct < TARGET:
                verdict = "below target"
                unit_below += 1
            out.append(f"{name[4:]:30} {lines_hit:>5}/{lines:<6} {line_pct:5.1f}% {lines_waived:>6}   "
                       f"{branches_hit:>5}/{branches:<6} {branch_pct:5.1f}% {branches_waived:>6}  {verdict}")
            table.append(f"| `{name[4:]}` | {lines_hit}/{lines} | {line_pct:.1f}% | {lines_waived} | "
                         f"{branches_hit}/{branches} | {branch_pct:.1f}% | {branches_waived} |")
        units = len(set(expected) | set(rows)) - unit_empty - unit_waived
        state = "PASS" if unit_below == 0 else "FAIL"
        out.append(f"build {build}: {state}, {units - unit_below} of {units} units at or above "
                   f"{TARGET:.0f}% of lines and branches, {unit_below} below, {unit_empty} without points, "
                   f"{unit_waived} waived as not in the build")
        below += unit_below
        for name in sorted(misses):
            missed_lines, missed_branches = misses[name]
            if missed_lines or missed_branches:
                out.append(f"missed {build} {name}: lines {ranges(missed_lines) or 'none'}; "
                           f"branches {' '.join(missed_branches) or 'none'}")

    # List the waivers at the lines they resolved to
    out.append("")
    for build, name, line, kind, start in listed:
        out.append(f"waiver {build} {name}:{line or '*'}{'/' + kind if kind else ''}  {start}")
    for key, reason in sorted(waivers.items()):
        if key not in used:
            line = f"{key[2] or '*'}{'/' + key[3] if key[3] else ''}"
            errors.append(f"waiver of {key[1]} line {line} in the {key[0]} build matches no point")
    out.append(f"waivers: {len(listed)} read, {len(waivers)} (build, line) pairs, {len(used & set(waivers))} used")
    for error in errors:
        out.append(f"coverage: FAIL: {error}")
    state = "PASS" if below == 0 and not errors else "FAIL"
    out.append(f"coverage: {state}, {below} units below {TARGET:.0f}% over both builds, {len(errors)} errors")
    text = "\n".join(out) + "\n"
    print(text, end="")
    if len(sys.argv) == 4:
        with open(sys.argv[3], "w") as handle:
            handle.write(text)
        with open(os.path.splitext(sys.argv[3])[0] + ".md", "w") as handle:
            handle.write("\n".join(table[1:]) + "\n")
    return 0 if state == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
