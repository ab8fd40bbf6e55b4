#!/usr/bin/env python3
"""Finish a flat gate model for a unit testbench."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("flat")
    parser.add_argument("model")
    parser.add_argument("module")
    parser.add_argument("--params", default="", help="NAME VALUE pairs the block was built with")
    parser.add_argument("--aliases", default="", help="registers to rebuild from flip-flops")
    parser.add_argument("--rtl", help="source of the module, for the defaults of other parameters")
    args = parser.parse_args()

    text = open(args.flat, encoding="utf-8").read()
    header = re.search(r"^module\s+" + re.escape(args.module) + r"\s*\(.*?\);\n", text, re.S | re.M)
    if not header:
        sys.exit(f"netlist_model: no module {args.module} in {args.flat}")
    pairs = args.params.split()
    values = dict(zip(pairs[0::2], pairs[1::2]))

    # Keep the defaults of the parameters that the build left alone
    if args.rtl:
        source = open(args.rtl, encoding="utf-8").read()
        module = re.search(r"^module\s+" + re.escape(args.module) + r"\s*#\((.*?)\)\s*\(", source, re.S | re.M)
        if module:
            for name, default in re.findall(
                r"parameter\s+(?:integer\s+)?(\w+)\s*=\s*([^,\n]+?)\s*(?:,|$)", module.group(1), re.M
            ):
                if name not in values:
                    if not re.fullmatch(r"\d+", default):
                        sys.exit(f"netlist_model: default of {name} is not a number ({default})")
                    values[name] = default

    # Declare the build parameters and stop on any other value
    lines = [f"  parameter {name} = {value};" for name, value in values.items()]
    if values:
        lines.append("  initial begin")
        for name, value in values.items():
            lines.append(f'    if ({name} != {value}) $fatal(1, "the netlist was built with {name} = {value}");')
        lines.append("  end")

    # Rebuild registers from the state of their flip-flops
    states = re.findall(r"^\s*reg (\\(\S+?)(?:\[(\d+)\])?\$\S*\.IQ) ;", text, re.M)
    for alias in args.aliases.split():
        bits = {int(index or 0): wire for wire, name, index in states if name == alias}
        if not bits or sorted(bits) != list(range(len(bits))):
            sys.exit(f"netlist_model: flip-flops of {alias} are missing from the netlist")
        width = len(bits)
        vector = ", ".join(bits[index] + " " for index in reversed(range(width)))
        lines.append(f"  wire [{width - 1}:0] {alias} = {{{vector}}};")
        print(f"netlist_model: register {alias} rebuilt from {width} flip-flops")

    text = text[: header.end()] + "\n".join(lines) + "\n" + text[header.end():]
    with open(args.model, "w", encoding="utf-8") as handle:
        handle.write(text)
    shown = ", ".join(f"{name}={value}" for name, value in values.items()) or "none"
    print(f"netlist_model: parameters {shown}, model in {args.model}")


if __name__ == "__main__":
    main()
