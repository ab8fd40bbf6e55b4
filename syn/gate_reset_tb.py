#!/usr/bin/env python3
"""Write an Icarus testbench that takes a gate netlist out of reset from X."""

import argparse
import os
import re
import sys

CONTROL_PATTERN = r"(valid|ready|sop|eop|err|irq|resp|_en)$"
ADVANCE_PATTERN = r"((^|_)adv(_next(_early)?)?|ready|_idle|_pop)$"
VALID_PATTERN = r"valid$"
RESET_CYCLES = 16
CHECK_CYCLES = 8


def read_ports(netlist, top):
    text = open(netlist, encoding="utf-8").read()
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?)\bendmodule\b", text, re.S)
    if not match:
        sys.exit(f"gate_reset_tb: module {top} not found in {netlist}")
    ports = []
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);", match.group(1), re.M
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        for name in names.split(","):
            ports.append((direction, name.strip(), width))
    if not ports:
        sys.exit(f"gate_reset_tb: no ports found for {top}")
    return ports


def control_outputs(ports, pattern=CONTROL_PATTERN):
    """Outputs of one bit, and outputs whose names match the pattern."""
    return [
        (name, width)
        for direction, name, width in ports
        if direction == "output" and (width == 1 or re.search(pattern, name))
    ]


def advance_inputs(ports, pattern=ADVANCE_PATTERN):
    """Inputs that let the block advance, valid inputs excepted."""
    if not pattern:
        return []
    return [
        (name, width)
        for direction, name, width in ports
        if direction == "input"
        and name not in ("clk", "rst")
        and re.search(pattern, name)
        and not re.search(VALID_PATTERN, name)
    ]


def liberty_pins(liberty):
    """Cell name and pins (direction, range, name) of a one-cell Liberty file."""
    text = open(liberty, encoding="utf-8").read()
    cell = re.search(r"^\s*cell\s*\(\s*(\w+)\s*\)", text, re.M).group(1)
    ranges = dict(
        (name, (int(msb), int(lsb)))
        for name, msb, lsb in re.findall(
            r"type\s*\(\s*(\w+)\s*\)\s*\{[^}]*?bit_from\s*:\s*(\d+)\s*;\s*bit_to\s*:\s*(\d+)", text
        )
    )
    ports = []
    for kind, name, body in re.findall(
        r"^\s*(pin|bus)\s*\(\s*(\w+)\s*\)\s*\{(.*?)(?=^\s*(?:pin|bus)\s*\(|\Z)", text, re.M | re.S
    ):
        direction = re.search(r"direction\s*:\s*(\w+)", body).group(1)
        vector = "[%d:%d] " % ranges[re.search(r"bus_type\s*:\s*(\w+)", body).group(1)] if kind == "bus" else ""
        ports.append((direction, vector, name))
    if not any(direction == "output" for direction, _, _ in ports):
        sys.exit(f"gate_reset_tb: no output pins found in {liberty}")
    return cell, ports


def macro_model(liberty, folder):
    """Black box of a RAM macro, whose read data is always unknown."""
    cell, ports = liberty_pins(liberty)
    lines = [f"module {cell} ({', '.join(name for _, _, name in ports)});"]
    lines += [f"  {direction} {vector}{name};" for direction, vector, name in ports]
    lines += [f"  assign {name} = 'bx;" for direction, _, name in ports if direction == "output"]
    path = os.path.join(folder, cell + ".v")
    with open(path, "w", encoding="utf-8") as out:
        out.write("\n".join(lines + ["endmodule", ""]))
    print(f"gate_reset_tb: black box of {cell} with {len(ports)} pins, wrote {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    parser.add_argument("--period", type=int, default=2500)
    parser.add_argument("--control", default=CONTROL_PATTERN)
    parser.add_argument(
        "--advance", default=ADVANCE_PATTERN, help="inputs driven high after reset, empty for none"
    )
    parser.add_argument("--macro", action="append", default=[], help="Liberty file of a RAM macro to model")
    args = parser.parse_args()

    # Model the RAM macros next to the testbench
    for liberty in args.macro:
        macro_model(liberty, os.path.dirname(os.path.abspath(args.output)))

    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    for required in ("clk", "rst"):
        if required not in names:
            sys.exit(f"gate_reset_tb: {args.top} has no port {required}")
    controls = control_outputs(ports, args.control)
    if not controls:
        sys.exit(f"gate_reset_tb: {args.top} has no control outputs to check")
    advances = advance_inputs(ports, args.advance)
    listed = " ".join(name for name, _ in advances) or "none"
    print(f"gate_reset_tb: inputs driven high after reset: {listed}")

    lines = ["`timescale 1ps / 1ps", "", "module orb_gate_reset_tb;", ""]
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} {vector}{name};")
    lines += ["", "  integer cycle;", "  integer unknown;", ""]

    # Instance by name
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(f"  {args.top} dut (")
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    # Clock
    lines += [
        "  initial clk = 1'b0;",
        f"  always #{args.period // 2} clk = ~clk;",
        "",
    ]

    # Hold every other input idle
    lines += ["  initial begin", "    rst = 1'b1;"]
    for direction, name, width in ports:
        if direction == "input" and name not in ("clk", "rst"):
            lines.append(f"    {name} = {width}'d0;")
    lines += [
        f'    $display("gate_reset: reset held for {RESET_CYCLES} cycles");',
        f"    repeat ({RESET_CYCLES}) @(posedge clk);",
        "    #1 rst = 1'b0;",
    ]

    # Let the pipelines advance, with nothing valid
    lines += [f"    {name} = {{{width}{{1'b1}}}};" for name, width in advances]
    lines += [
        f'    $display("gate_reset: driven high after reset: {listed}");',
        "    unknown = 0;",
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk);",
    ]
    for name, _ in controls:
        lines += [
            f"      if (^{name} === 1'bx) begin",
            f'        $display("gate_reset: cycle %0d {name} unknown (%b)", cycle, {name});',
            "        unknown = unknown + 1;",
            "      end",
        ]
    lines += [
        "    end",
        f'    $display("gate_reset: {len(controls)} control outputs checked over '
        f'{CHECK_CYCLES} cycles after reset");',
        "    if (unknown == 0) $display(\"gate_reset: PASS\");",
        '    else $display("gate_reset: FAIL, %0d unknown samples", unknown);',
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(args.output, "w", encoding="utf-8") as out:
        out.write("\n".join(lines))
    print(f"gate_reset_tb: {len(ports)} ports, {len(controls)} control outputs, wrote {args.output}")


if __name__ == "__main__":
    main()
