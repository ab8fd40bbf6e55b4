#!/usr/bin/env python3
"""Random simulation of one unit as read by slang and by the native Verilog reader"""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

MITER = """
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions -I{rtl} --top {unit} {slang_params} {files}
hierarchy -top {unit}
proc; flatten; opt_clean
rename {unit} gold
design -stash gold
read_verilog -defer -sv -I{rtl} {files}
{chparams}
hierarchy -top {unit}
proc; flatten; opt_clean
rename {unit} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -ignore_gold_x gold gate miter
hierarchy -top miter
opt_clean
memory_map
bwmuxmap
opt_clean
write_verilog -noattr {out}
"""

TESTBENCH = """
`timescale 1ns/1ps
module tb;
  reg clk = 0;
{declarations}
  wire trigger;
  integer cycle, errors = 0, unknown = 0;
  miter dut (.in_clk(clk), {connections}, .trigger(trigger));
  initial begin
    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin
{drives}
      #1;
      if (trigger !== 1'b0 && trigger !== 1'b1 && cycle >= {reset_cycles}) unknown = unknown + 1;
      if (trigger === 1'b1) begin
        errors = errors + 1;
        if (errors <= 5) $display("mismatch at cycle %0d", cycle);
      end
      #4 clk = 1;
      #5 clk = 0;
    end
    $display("reader_check: %0d cycles, %0d mismatches, %0d unknown after reset", {cycles}, errors, unknown);
    $finish;
  end
endmodule
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--cycles", type=int, default=5000)
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--work", default=str(ROOT / "build" / "reader_check"))
    args = parser.parse_args()

    work = Path(args.work) / args.unit
    work.mkdir(parents=True, exist_ok=True)
    files = " ".join(str(Path(f).resolve()) for f in args.files)
    script = MITER.format(
        rtl=ROOT / "rtl",
        unit=args.unit,
        files=files,
        slang_params=" ".join(f"-G {p}" for p in args.param),
        chparams="\n".join(f"chparam -set {p.split('=')[0]} {p.split('=')[1]} {args.unit}" for p in args.param),
        out=work / "miter.v",
    )
    (work / "miter.ys").write_text(script)
    print(f"reader_check: building the miter of {args.unit}")
    subprocess.run(["yosys", "-m", "slang", "-q", "-l", str(work / "miter.log"), "-s", str(work / "miter.ys")],
                   check=True, stdout=subprocess.DEVNULL)

    # Drive every input but the clock at random, with reset held at the start.
    # The miter names its inputs in_*, which keeps out the inputs of functions.
    netlist = (work / "miter.v").read_text()
    start = netlist.index("module miter")
    body = netlist[start:netlist.index("endmodule", start)]
    ports = []
    for match in re.finditer(r"^\s*input\s+(?:wire\s+)?(\[(\d+):0\]\s+)?\\?([\w$.\[\]]+)\s*;", body, re.M):
        width = int(match.group(2)) + 1 if match.group(2) else 1
        name = match.group(3)
        if name.startswith("in_") and name != "in_clk":
            ports.append((name, width))
    if not ports:
        sys.exit("reader_check: FAIL: no inputs found in the miter")
    rng = random.Random(args.seed)
    declarations, connections, drives = [], [], []
    for name, width in ports:
        declarations.append(f"  reg [{width - 1}:0] {name};")
        connections.append(f".{name}({name})")
        words = "{" + ", ".join(["$random(seed)"] * ((width + 31) // 32)) + "}"
        if name == "in_rst":
            drives.append(f"      {name} = (cycle < {args.reset_cycles}) ? 1'b1 : ($random(seed) % 500 == 0);")
        else:
            drives.append(f"      {name} = {words};")
    declarations.append(f"  integer seed = {rng.randrange(1 << 30)};")
    (work / "tb.v").write_text(TESTBENCH.format(
        declarations="\n".join(declarations), connections=", ".join(connections),
        drives="\n".join(drives), cycles=args.cycles, reset_cycles=args.reset_cycles))

    print(f"reader_check: simulating {args.cycles} cycles with {len(ports)} inputs at random")
    subprocess.run(["iverilog", "-g2005", "-o", str(work / "sim"), str(work / "tb.v"), str(work / "miter.v")],
                   check=True)
    result = subprocess.run(["vvp", "-n", str(work / "sim")], capture_output=True, text=True, check=True)
    print(result.stdout.strip())
    summary = re.search(r"reader_check: (\d+) cycles, (\d+) mismatches", result.stdout)
    if not summary or int(summary.group(1)) != args.cycles:
        sys.exit("reader_check: FAIL: the simulation did not finish")
    if int(summary.group(2)) != 0:
        sys.exit("reader_check: FAIL: the readers disagree")
    print("reader_check: PASS")


if __name__ == "__main__":
    main()
