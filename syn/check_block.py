#!/usr/bin/env python3
"""Routed checks of one block, read from its flow reports."""

import argparse
import json
import os
import re
import sys

SIGNOFF_LINES = {
    "unrouted": re.compile(r"^signoff: unrouted nets (\d+)$"),
    "corner": re.compile(r"^signoff: corner (\S+) setup (-?\d+(?:\.\d+)?) hold (-?\d+(?:\.\d+)?)$"),
    "header": re.compile(r"^signoff: worst (setup|hold) path$"),
    "done": re.compile(r"^signoff: done$"),
}


class CheckError(Exception):
    pass


def read(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise CheckError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def router_violations(logs):
    text = read(os.path.join(logs, "5_2_route.log"))
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise CheckError("no violation count in 5_2_route.log")
    if "Complete detail routing" not in text and "DRT-0198" not in text:
        raise CheckError("5_2_route.log does not show a completed detailed route")
    return int(counts[-1])


def signoff_figures(path, corners):
    figures = {"slack": {}}
    for line in read(path).splitlines():
        if not line.startswith("signoff:"):
            continue
        for kind, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise CheckError(f"unparsed line in {os.path.basename(path)}: {line}")
        if kind == "unrouted":
            figures["unrouted"] = int(match.group(1))
        elif kind == "corner":
            figures["slack"][match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif kind == "done":
            figures["done"] = True
    if not figures.get("done"):
        raise CheckError(f"{os.path.basename(path)} stops before 'signoff: done'")
    if "unrouted" not in figures:
        raise CheckError(f"no unrouted net count in {os.path.basename(path)}")
    for corner in corners:
        if corner not in figures["slack"]:
            raise CheckError(f"no slack at corner {corner} in {os.path.basename(path)}")
    return figures


def size_figures(logs):
    metrics = json.loads(read(os.path.join(logs, "5_1_grt.json")))
    stage = "globalroute__design__instance__"
    figures = {}
    for name, key in (("cells", "count__stdcell"), ("area", "area__stdcell"),
                      ("utilization", "utilization")):
        value = metrics.get(stage + key)
        if not isinstance(value, (int, float)):
            raise CheckError(f"no {stage}{key} in 5_1_grt.json")
        figures[name] = value
    figures["macros"] = metrics.get(stage + "count__macros", 0)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="work area of the block")
    parser.add_argument("nickname")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--json", help="write the figures here")
    args = parser.parse_args()

    logs = os.path.join(args.work, "logs", "asap7", args.nickname, "base")
    corners = args.corners.split()
    figures = {"block": args.nickname}
    failures = []
    try:
        figures.update(size_figures(logs))
        figures["violations"] = router_violations(logs)
        signoff = signoff_figures(os.path.join(args.work, "signoff.log"), corners)
        figures["unrouted"] = signoff["unrouted"]
        figures["slack"] = {corner: signoff["slack"][corner] for corner in corners}
    except (CheckError, json.JSONDecodeError) as error:
        print(f"check_block: FAIL: {error}")
        if args.json:
            with open(args.json, "w", encoding="utf-8") as handle:
                json.dump(dict(figures, error=str(error)), handle)
        return 1

    print(f"check_block: {figures['cells']} cells, area {figures['area']:.1f} um^2, "
          f"utilization {100 * figures['utilization']:.1f} %")
    print(f"check_block: router violations {figures['violations']}")
    if figures["violations"] != 0:
        failures.append("router violations")
    print(f"check_block: unrouted nets {figures['unrouted']}")
    if figures["unrouted"] != 0:
        failures.append("unrouted nets")
    for corner in corners:
        setup, hold = figures["slack"][corner]
        print(f"check_block: corner {corner} setup {setup:+.1f} ps, hold {hold:+.1f} ps")
        if setup < 0:
            failures.append(f"setup at {corner}")
        if hold < 0:
            failures.append(f"hold at {corner}")
    if args.json:
        with open(args.json, "w", encoding="utf-8") as handle:
            json.dump(dict(figures, failures=failures), handle)
    if failures:
        print(f"check_block: FAIL: {', '.join(failures)}")
        return 1
    print("check_block: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
