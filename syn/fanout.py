#!/usr/bin/env python3
"""Fanout of hold-enable registers in a flat synthesized netlist"""

import argparse
import gzip
import re
import sys
from collections import defaultdict

INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", re.M)


def fail(message):
    print(f"fanout: FAIL: {message}", file=sys.stderr)
    sys.exit(1)


def read_pin_directions(paths):
    """Map cell name to its output pins and whether it is sequential"""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text):
            name = match.group(1)
            end = text.find("\n  cell ", match.end())
            if end < 0:
                end = len(text)
            body = text[match.end() : end]
            outputs = set()
            for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{([^{}]*)", body):
                if re.search(r"direction\s*:\s*\"?output", pin.group(2)):
                    outputs.add(pin.group(1))
            for bus in re.finditer(r"\bbus\s*\(\s*\"?(\w+)\"?\s*\)\s*\{([^{}]*)", body):
                if re.search(r"direction\s*:\s*\"?output", bus.group(2)):
                    outputs.add(bus.group(1))
            sequential = re.search(r"\b(ff|latch|ff_bank|memory)\s*\(", body) is not None
            cells[name] = (outputs, sequential)
    return cells


def split_bits(expression):
    """Net names of one connection, concatenations split"""
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        expression = expression[1:-1]
    parts = [part.strip() for part in expression.split(",")]
    return [part for part in parts if part and not re.match(r"^\d+'[bhd]", part)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--port", action="append", default=[])
    parser.add_argument("--reg", action="append", default=[],
                        help="regular expression on flip-flop instance names")
    args = parser.parse_args()

    cells = read_pin_directions(args.lib)
    with open(args.netlist) as handle:
        text = handle.read()
    modules = re.findall(r"^module\s+(\S+)", text, re.M)
    if len(modules) != 1:
        fail(f"expects a flat netlist, found {len(modules)} modules")
    body = text[text.find(";", text.find("module")) + 1 : text.rfind("endmodule")]

    # Join nets that an assign ties together
    alias = {}

    def find(net):
        while alias.get(net, net) != net:
            net = alias[net]
        return net

    for left, right in ASSIGN.findall(body):
        for a, b in zip(split_bits(left), split_bits(right)):
            alias[find(a)] = find(b)

    # Build the drivers and loads of every net
    loads = defaultdict(list)
    outputs_of = {}
    sequential = set()
    unknown = set()
    count = 0
    for cell, name, pins in INSTANCE.findall(body):
        if cell in ("module", "input", "output", "wire", "assign", "reg"):
            continue
        if cell not in cells:
            unknown.add(cell)
            continue
        count += 1
        out_pins, is_sequential = cells[cell]
        if is_sequential:
            sequential.add(name)
        outs = []
        for pin, expression in CONNECTION.findall(pins):
            for net in split_bits(expression):
                net = find(net)
                if pin in out_pins:
                    outs.append(net)
                else:
                    loads[net].append((name, pin))
        outputs_of[name] = outs
    if unknown:
        fail("cells missing from the libraries: " + " ".join(sorted(unknown)))
    if count == 0:
        fail("no cell instances read")

    def cone(start_nets):
        """Direct pin loads and flip-flops reached through logic"""
        direct = sum(len(loads[net]) for net in start_nets)
        seen = set()
        flops = set()
        queue = list(start_nets)
        while queue:
            net = queue.pop()
            for name, _pin in loads[net]:
                if name in seen:
                    continue
                seen.add(name)
                if name in sequential:
                    flops.add(name)
                else:
                    queue.extend(outputs_of[name])
        return direct, len(flops)

    print(f"fanout: {count} cells, {len(sequential)} sequential")
    for port in args.port:
        net = find(port)
        if net not in loads:
            fail(f"port {port} has no loads")
        direct, flops = cone([net])
        print(f"fanout: port {port}: {direct} pin loads, {flops} flip-flops")
    for pattern in args.reg:
        regex = re.compile(pattern)
        names = sorted(name for name in sequential if regex.search(name.lstrip("\\")))
        if not names:
            fail(f"no flip-flop matches {pattern}")
        for name in names:
            direct, flops = cone(outputs_of[name])
            print(f"fanout: {name.lstrip(chr(92))}: {direct} pin loads, {flops} flip-flops")


if __name__ == "__main__":
    main()
