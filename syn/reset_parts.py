#!/usr/bin/env python3
"""Reset check of the module netlists of a stitched build top."""

import argparse
import concurrent.futures
import os
import re
import resource
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gate_reset_tb import control_outputs, read_ports  # noqa: E402

GATE_RESET_TB = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gate_reset_tb.py")
MACRO_PATTERN = r"^\s*((?:fakeram|fakeregfile)\w*)\s"


def free_gb():
    with open("/proc/meminfo", encoding="utf-8") as info:
        for line in info:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1048576
    return 0.0


def limit_memory(gigabytes):
    if not gigabytes:
        return None
    size = int(gigabytes * 1024**3)
    return lambda: resource.setrlimit(resource.RLIMIT_AS, (size, size))


class Checker:
    def __init__(self, args):
        self.args = args
        self.top = args.top_dir
        flow = os.environ.get("FLOW_HOME")
        if not flow:
            sys.exit("reset_parts: FLOW_HOME is not set")
        self.verilog = os.path.join(flow, "platforms", "asap7", "verilog")
        stdcell = os.path.join(self.verilog, "stdcell")
        if not os.path.isdir(stdcell):
            sys.exit(f"reset_parts: no cell models in {stdcell}")
        self.cells = sorted(os.path.join(stdcell, name) for name in os.listdir(stdcell) if "RVT" in name)
        self.cells.append(os.path.join(stdcell, "empty.v"))

        # Kept modules and the ones each instantiates
        parts_file = os.path.join(self.top, "parts.txt")
        if not os.path.isfile(parts_file):
            sys.exit(f"reset_parts: no {parts_file}")
        with open(parts_file, encoding="utf-8") as parts:
            self.parts = [line.split()[0] for line in parts if line.strip()]
        self.texts = {}
        for part in self.parts:
            path = self.netlist(part)
            if not os.path.isfile(path):
                sys.exit(f"reset_parts: no netlist {path}")
            with open(path, encoding="utf-8") as netlist:
                self.texts[part] = netlist.read()
        names = set(self.parts)
        self.children = {}
        for part in self.parts:
            used = set(re.findall(r"^\s*(\w+)\s", self.texts[part], re.M))
            self.children[part] = (used & names) - {part}

    def netlist(self, part):
        return os.path.join(self.top, "mapped", part + ".v")

    def closure(self, part):
        seen = set()
        todo = [part]
        while todo:
            name = todo.pop()
            if name not in seen:
                seen.add(name)
                todo.extend(self.children[name])
        return sorted(seen)

    def macro_models(self, files):
        macros = set()
        for path in files:
            with open(path, encoding="utf-8") as netlist:
                macros.update(re.findall(MACRO_PATTERN, netlist.read(), re.M))
        folder = os.path.join(self.args.out_dir, "macros")
        os.makedirs(folder, exist_ok=True)
        models = []
        for macro in sorted(macros):
            found = [
                os.path.join(self.verilog, macro + ext)
                for ext in (".v", ".sv")
                if os.path.isfile(os.path.join(self.verilog, macro + ext))
            ]
            if not found:
                raise FileNotFoundError(f"no model of macro {macro}")

            # Icarus rejects the edge-sensitive paths of the macro models,
            # so a copy without the specify block, which holds timing only,
            # is compiled instead
            with open(found[0], encoding="utf-8") as source:
                text = source.read()
            text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
            copy = os.path.join(folder, os.path.basename(found[0]))
            with open(f"{copy}.{threading.get_ident()}", "w", encoding="utf-8") as model:
                model.write(text)
            os.replace(model.name, copy)
            models.append(copy)
        return models

    def check(self, part):
        """Return (verdict, detail) with verdict pass, fail or skip."""
        ports = read_ports(self.netlist(part), part)
        names = {name for direction, name, _ in ports if direction == "input"}
        if "rst" not in names:
            return "skip", "no reset input"
        if "clk" not in names:
            return "skip", "no clock input"
        controls = control_outputs(ports)
        if not controls:
            return "skip", "no control outputs"

        work = os.path.join(self.args.out_dir, part)
        os.makedirs(work, exist_ok=True)
        bench = os.path.join(work, "tb.v")
        run = subprocess.run(
            [sys.executable, GATE_RESET_TB, self.netlist(part), part, bench], capture_output=True, text=True
        )
        if run.returncode:
            return "fail", "testbench not written: " + run.stderr.strip()[-200:]

        # Compile with every module below and the cell and macro models
        files = [self.netlist(name) for name in self.closure(part)]
        try:
            models = self.macro_models(files)
        except FileNotFoundError as error:
            return "fail", str(error)
        image = os.path.join(work, "tb.vvp")
        limit = limit_memory(self.args.memory_limit)
        with open(os.path.join(work, "compile.log"), "w", encoding="utf-8") as log:
            try:
                run = subprocess.run(
                    ["iverilog", "-g2012", "-o", image, bench] + files + models + self.cells,
                    stdout=log,
                    stderr=subprocess.STDOUT,
                    timeout=self.args.timeout,
                    preexec_fn=limit,
                )
            except subprocess.TimeoutExpired:
                return "fail", f"compile stopped after {self.args.timeout} s"
        if run.returncode:
            return "fail", f"compile failed with status {run.returncode}, see {log.name}"

        # Simulate and read the verdict
        usage = os.path.join(work, "time.txt")
        try:
            run = subprocess.run(
                ["/usr/bin/time", "-v", "-o", usage, "vvp", "-n", image],
                capture_output=True,
                text=True,
                timeout=self.args.timeout,
                preexec_fn=limit,
            )
        except subprocess.TimeoutExpired:
            return "fail", f"simulation stopped after {self.args.timeout} s"
        with open(os.path.join(work, "run.log"), "w", encoding="utf-8") as log:
            log.write(run.stdout + run.stderr)
        lines = [line for line in run.stdout.splitlines() if line.startswith("gate_reset:")]
        unknown = sorted({line.split()[3] for line in lines if re.match(r"gate_reset: cycle \d+ \S+ unknown", line)})
        passed = [line for line in lines if line == "gate_reset: PASS"]
        failed = [line for line in lines if line.startswith("gate_reset: FAIL")]
        checked = [line for line in lines if "control outputs checked" in line]
        if run.returncode or not checked or len(passed) + len(failed) != 1:
            return "fail", f"simulation gave no verdict (status {run.returncode}), see {log.name}"
        if failed or unknown:
            return "fail", "unknown after reset: " + " ".join(unknown)
        return "pass", f"{len(controls)} control outputs known"

    def guarded(self, part):
        while free_gb() < self.args.min_free_gb:
            print(f"reset_parts: {part} waits for {self.args.min_free_gb} GB of free memory", flush=True)
            time.sleep(60)
        start = time.time()
        try:
            verdict, detail = self.check(part)
        except (OSError, SystemExit) as error:
            verdict, detail = "fail", f"not checked: {error}"
        return part, verdict, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top_dir", help="work folder of a build top, such as build/syn/top_small")
    parser.add_argument("out_dir", help="folder for the testbenches and logs")
    parser.add_argument(
        "--prefix", action="append", default=[], help="check only the modules whose names start with this (repeatable)"
    )
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "1")))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each compile and simulation")
    parser.add_argument("--memory-limit", type=float, default=0, help="address space of each tool in GB")
    parser.add_argument("--min-free-gb", type=float, default=4)
    args = parser.parse_args()

    checker = Checker(args)
    parts = [part for part in checker.parts if not args.prefix or part.startswith(tuple(args.prefix))]
    if not parts:
        sys.exit(f"reset_parts: no module starts with {' or '.join(args.prefix)}")
    os.makedirs(args.out_dir, exist_ok=True)
    print(f"reset_parts: {len(parts)} modules of {args.top_dir}, {args.jobs} at a time", flush=True)

    counts = {"pass": 0, "fail": 0, "skip": 0}
    with open(os.path.join(args.out_dir, "results.txt"), "w", encoding="utf-8") as results:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            for part, verdict, detail, seconds in pool.map(checker.guarded, parts):
                label = {"pass": "PASS", "fail": "FAIL", "skip": "NOT CHECKABLE"}[verdict]
                line = f"{part}: {label}, {detail} ({seconds:.0f} s)"
                print(f"reset_parts: {line}", flush=True)
                results.write(line + "\n")
                counts[verdict] += 1
        summary = f"{counts['pass']} passed, {counts['fail']} failed, {counts['skip']} not checkable"
        results.write(summary + "\n")
    print(f"reset_parts: {summary}")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
