#!/usr/bin/env python3
"""Finish a flat gate model for a unit testbench."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gate_reset_tb import liberty_pins  # noqa: E402

# Behaviour of the RAM macros, taken from the array models of the RAM wrappers.
# A read of the word being written returns the inverted write data, as there.
SINGLE_PORT = """\
  reg {data} mem[0:{last}];
  reg {data} rd_data;
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_data <= ~wd_in;
      end else begin
        rd_data <= mem[addr_in];
      end
    end
  end
  assign rd_out = rd_data;
"""
TWO_PORT = """\
  reg {data} mem[0:{last}];
  reg {data} rd_data;
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
  always @(posedge rclk) begin
    if (ren_in) rd_data <= (wen_in && waddr_in == raddr_in) ? ~wdata_in : mem[raddr_in];
  end
  assign rdata_out = rd_data;
"""
MACRO_PINS = {
    ("addr_in", "ce_in", "clk", "rd_out", "wd_in", "we_in"): (SINGLE_PORT, "rd_out", "addr_in"),
    ("raddr_in", "rclk", "rdata_out", "ren_in", "waddr_in", "wclk", "wdata_in", "wen_in", "wmask_in"): (
        TWO_PORT, "rdata_out", "raddr_in"),
}


def macro_model(liberty, folder):
    """Write a behavioural model of a fakeram or fakeregfile macro from its Liberty pins."""
    cell, ports = liberty_pins(liberty)
    vectors = {name: vector for _, vector, name in ports}
    shape = MACRO_PINS.get(tuple(sorted(vectors)))
    if not shape:
        sys.exit(f"netlist_model: no behaviour for the pins of {cell} ({', '.join(sorted(vectors))})")
    body, data, address = shape
    msb = int(re.match(r"\[(\d+):", vectors[address]).group(1))
    lines = [f"module {cell} ({', '.join(name for _, _, name in ports)});"]
    lines += [f"  {direction} wire {vector}{name};" for direction, vector, name in ports]
    lines.append(body.format(data=vectors[data].strip(), last=2 ** (msb + 1) - 1))
    path = os.path.join(folder, cell + ".v")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "endmodule\n")
    print(f"netlist_model: model of macro {cell}, {2 ** (msb + 1)} words of {vectors[data].strip()}, in {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("flat")
    parser.add_argument("model")
    parser.add_argument("module")
    parser.add_argument("--params", default="", help="NAME VALUE pairs the block was built with")
    parser.add_argument("--free", default="", help="parameters declared without a check of their value")
    parser.add_argument("--aliases", default="", help="registers to rebuild from flip-flops")
    parser.add_argument("--rtl", help="source of the module, for the defaults of other parameters")
    parser.add_argument("--macro", action="append", default=[], help="Liberty file of a RAM macro to model")
    args = parser.parse_args()

    # Model the RAM macros next to the netlist model
    for liberty in args.macro:
        macro_model(liberty, os.path.dirname(os.path.abspath(args.model)))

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

    # Declare the build parameters and stop on any other value, except for
    # the free ones, which the build leaves without effect on the netlist
    free = args.free.split()
    for name in free:
        if name not in values:
            sys.exit(f"netlist_model: free parameter {name} is not a parameter of the build")
    lines = [f"  parameter {name} = {value};" for name, value in values.items()]
    checked = {name: value for name, value in values.items() if name not in free}
    if checked:
        lines.append("  initial begin")
        for name, value in checked.items():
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
    shown = ", ".join(f"{name}={value}" + (" (free)" if name in free else "") for name, value in values.items()) or "none"
    print(f"netlist_model: parameters {shown}, model in {args.model}")


if __name__ == "__main__":
    main()
