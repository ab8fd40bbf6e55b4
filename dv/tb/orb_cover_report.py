#!/usr/bin/env python3
"""Summarise the test plan's cover points from Verilator coverage data files"""

import collections
import os
import re
import sys

BUILDS = ("400g", "100g")

# Bins of the channelized mode, which count in the large build only from the runs of the mode
MODE_GROUP_PREFIX = "cg_chan_"
MODE_COVER_SUFFIX = "_cover"


def is_mode_group(group):
    """Tell whether a cover point belongs to the channelized mode"""
    return group.startswith(MODE_GROUP_PREFIX) or group.endswith(MODE_COVER_SUFFIX)


def read_bins(paths):
    """Return {(group, point): {bin: count}} summed over every file"""
    points = collections.defaultdict(lambda: collections.defaultdict(int))
    for path in paths:
        with open(path, encoding="latin-1") as handle:
            for line in handle:
                if not line.startswith("C '"):
                    continue
                key, count = line[3:].rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
                hierarchy = fields.get("h", "")

                # Cover properties of the bound cover modules, summed over their instances
                if fields.get("t") == "user":
                    # Verilator names a module with parameters module__N4 or the like
                    module = fields.get("page", "").replace("v_user/", "").split("__")[0]
                    if module.endswith(MODE_COVER_SUFFIX) and fields.get("o"):
                        points[(module, "property")][fields["o"]] += int(count)
                    continue
                if fields.get("t") != "covergroup":
                    continue
                group, point = hierarchy.split(".")[0].replace("__vlAnonCG_", ""), ".".join(hierarchy.split(".")[1:-1])
                points[(group, point)][fields.get("bin", hierarchy)] += int(count)
    return points


def summarise(points, prefix="cover"):
    """Print the bins hit per cover point and in all, and return (hit, total)"""
    total = 0
    hit = 0
    for (group, point), bins in sorted(points.items()):
        covered = sum(1 for count in bins.values() if count > 0)
        total += len(bins)
        hit += covered
        missing = [name for name, count in bins.items() if count == 0]
        text = f"{prefix}: {group}.{point}: {covered} of {len(bins)} bins"
        if missing and len(missing) <= 6:
            text += f" (missing {', '.join(missing)})"
        print(text)
    print(f"{prefix}: {hit} of {total} bins hit ({100.0 * hit / total:.1f}%)")
    return hit, total


def build_of(path):
    """Return the build of a run from its build folder, such as tb_400g or tb_100g_pair"""
    match = re.match(r"tb_(\d+g)", os.path.basename(os.path.dirname(os.path.abspath(path))))
    return match.group(1) if match else None


def is_mode_run(path):
    """Tell whether a run is of the channelized mode, from its build folder (tb_400g_chan)"""
    return os.path.basename(os.path.dirname(os.path.abspath(path))).endswith("_chan")


def read_ruled_out(path, errors):
    """Return {(build, bin): reason} from the list of bins that the specification rules out"""
    ruled_out = {}
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) != 3 or not parts[2].strip() or parts[0] not in BUILDS + ("both",):
                errors.append(f"ruled-out line without build, bin and reason: {text.strip()}")
                continue
            build, name, reason = parts
            for each in (BUILDS if build == "both" else [build]):
                ruled_out[(each, name)] = reason
    return ruled_out


def check(paths, ruled_path):
    """Check every bin of each build as hit or ruled out, and return the exit status"""
    errors = []
    ruled_out = read_ruled_out(ruled_path, errors)
    by_build = collections.defaultdict(list)
    for path in paths:
        if not os.path.isfile(path):
            errors.append(f"no coverage file {path}")
        elif build_of(path) not in BUILDS:
            errors.append(f"{path} is not in the build folder of a known build")
        else:
            by_build[build_of(path)].append(path)

    for build in BUILDS:
        points = read_bins(by_build[build])
        if not points:
            errors.append(f"no cover point data for the {build} build")
            continue

        # The large build takes the bins of the mode from its runs of the mode alone
        mode_runs = [path for path in by_build[build] if is_mode_run(path)]
        if build == "400g":
            if not mode_runs:
                errors.append(f"no run of the channelized mode for the {build} build")
            mode_points = read_bins(mode_runs)
            for key in points:
                if is_mode_group(key[0]):
                    points[key] = {name: mode_points.get(key, {}).get(name, 0) for name in points[key]}
        print(f"cover {build}: {len(by_build[build])} runs, {len(mode_runs)} of the channelized mode")
        summarise(points, f"cover {build}")
        bins = {f"{group}.{point}.{name}": count
                for (group, point), counts in points.items() for name, count in counts.items()}

        # Every bin is hit or ruled out, and no ruled-out bin is hit
        ruled = 0
        for name, count in sorted(bins.items()):
            if (build, name) in ruled_out:
                ruled += 1
                if count:
                    errors.append(f"{build}: {name} is ruled out but was hit {count} times")
            elif not count:
                errors.append(f"{build}: {name} was not hit and is not ruled out")
        for each, name in sorted(ruled_out):
            if each == build and name not in bins:
                errors.append(f"{build}: ruled-out {name} names no bin")

            # A bin of the mode that the other build rules out must exist here, so that a cover
            # module left out of this build fails
            if each != build and is_mode_group(name.split(".")[0]) and name not in bins:
                errors.append(f"{build}: {name} of the channelized mode has no data")
        print(f"cover {build}: {ruled} bins ruled out by {os.path.basename(ruled_path)}")

    for error in errors:
        print(f"cover: FAIL: {error}")
    print(f"cover: {'FAIL' if errors else 'PASS'}, {len(errors)} errors")
    return 1 if errors else 0


def main():
    args = sys.argv[1:]
    ruled_path = None
    if args[:1] == ["--ruled-out"] and len(args) >= 2:
        ruled_path = args[1]
        args = args[2:]
    if ruled_path is not None:
        if not os.path.isfile(ruled_path):
            print(f"cover: FAIL: no ruled-out list {ruled_path}")
            return 1
        return check(args, ruled_path)
    if not args:
        print("usage: orb_cover_report.py [--ruled-out LIST] COVERAGE.dat ...")
        return 1
    points = read_bins(args)
    if not points:
        print("cover: no covergroup data found")
        return 1
    summarise(points)
    return 0


if __name__ == "__main__":
    sys.exit(main())
