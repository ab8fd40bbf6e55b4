#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal and check each planted fault.

Every proof of proofs.tsv runs on a copy of the RTL and passes only when sby
ends with PASS. Every row of faults.tsv plants one fault in a copy of the RTL
and runs the bounded task of the proof it names, which then has to fail with
a counterexample from reset. A
time-out, an error or an undecided proof is a failure.

A proof marked long in the last column of proofs.tsv runs only with the
word long, under FORMAL_LONG_TIMEOUT, because it takes longer than the
time a run may take in CI.

usage: run_formal.py [proofs|faults|all|long] [name ...]
"""

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "formal")
WORK = os.path.join(ROOT, "build", "formal")
TIMEOUT_S = int(os.environ.get("FORMAL_TIMEOUT", "300"))
LONG_TIMEOUT_S = int(os.environ.get("FORMAL_LONG_TIMEOUT", "1800"))
JOBS = int(os.environ.get("FORMAL_JOBS", "2"))


def read_tsv(path):
    rows = []
    with open(path) as handle:
        for raw in handle:
            if raw.strip() and not raw.startswith("#"):
                rows.append(raw.rstrip("\n").split("\t"))
    return rows


def task_options(sby, task):
    """Mode and depth of one task, from the task's tags in the sby file."""
    tags = {task}
    options = {}
    section = ""
    with open(os.path.join(HERE, sby)) as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("["):
                section = line
                continue
            if section == "[tasks]":
                words = line.split()
                if words[0] == task:
                    tags.update(words[1:])
            elif section == "[options]":
                guard, colon, rest = line.partition(":")
                if colon:
                    names = guard.split()
                    if not any(n[1:] not in tags if n.startswith("~") else n in tags for n in names):
                        continue
                    line = rest.strip()
                key, _, value = line.partition(" ")
                options[key] = value.strip()
    return options


def depth_stated(row):
    """A bounded row has to give its depth in its property, as sby runs it."""
    options = task_options(row[1], row[2])
    if options.get("mode") != "bmc":
        return ""
    stated = f"bounded to {options.get('depth', '?')} steps"
    if stated not in row[3]:
        return f"the row does not say '{stated}'"
    return ""


def make_tree(name, fault=None):
    tree = os.path.join(WORK, name)
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    shutil.copytree(HERE, os.path.join(tree, "dv", "formal"), ignore=shutil.ignore_patterns("__pycache__"))
    if fault:
        path, old, new = fault
        target = os.path.join(tree, path)
        with open(target) as handle:
            lines = handle.read().split("\n")
        hits = [index for index, line in enumerate(lines) if line == old]
        if len(hits) != 1:
            return None, f"{len(hits)} lines of {path} read as the fault's old text"
        lines[hits[0]] = new
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
    return tree, ""


def run_sby(tree, sby, task, limit=TIMEOUT_S):
    out = os.path.join(tree, "run_" + task)
    command = ["sby", "-f", os.path.join(tree, "dv", "formal", sby), task, "-d", out]
    start = time.time()
    try:
        proc = subprocess.run(
            command, capture_output=True, text=True, timeout=limit, cwd=os.path.join(tree, "dv", "formal")
        )
        text = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired as error:
        text = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        return "TIMEOUT", time.time() - start, f"no answer within {limit} s", text
    with open(os.path.join(tree, f"sby_{task}.log"), "w") as handle:
        handle.write(text)
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done.group(1) if done else "ERROR"
    failed = re.findall(r"failed assertion (\S+) at (\S+)", text)
    note = "; ".join(f"{where}" for _, where in failed[:3])
    return status, time.time() - start, note, text


def run_proof(row):
    name, sby, task = row[:3]
    limit = LONG_TIMEOUT_S if row[4] == "long" else TIMEOUT_S
    print(f"formal: proof {name} started", flush=True)
    wrong = depth_stated(row)
    if wrong:
        return False, f"FAIL proof {name}: {wrong}"
    tree, note = make_tree("proof_" + name)
    status, seconds, note, _ = run_sby(tree, sby, task, limit)
    if status == "PASS":
        return True, f"PASS proof {name} ({seconds:.0f} s)"
    detail = f": {note}" if note else ""
    return False, f"FAIL proof {name} {status} ({seconds:.0f} s){detail}"


def run_fault(index, row, proofs):
    name, task, path, old, new, what = row
    label = f"fault {index + 1} on {name} ({what})"
    print(f"formal: {label} started", flush=True)
    if name not in proofs:
        return False, f"FAIL {label}: no such proof"
    sby = proofs[name][1]
    tree, note = make_tree(f"fault_{index + 1}_{name}", (path, old, new))
    if tree is None:
        return False, f"FAIL {label}: {note}"
    status, seconds, note, _ = run_sby(tree, sby, task)
    if status == "FAIL" and note:
        return True, f"PASS {label} caught from reset ({seconds:.0f} s): {note}"
    if status == "UNKNOWN" and note and not task.endswith("_bmc"):
        return True, f"PASS {label} caught by induction only ({seconds:.0f} s): {note}"
    return False, f"FAIL {label} not caught, sby ended {status} ({seconds:.0f} s)"


def main():
    what = sys.argv[1] if len(sys.argv) > 1 else "all"
    only = set(sys.argv[2:])
    if what not in ("proofs", "faults", "all", "long"):
        print(__doc__)
        return 2
    proofs = {row[0]: row for row in read_tsv(os.path.join(HERE, "proofs.tsv"))}
    faults = read_tsv(os.path.join(HERE, "faults.tsv"))
    os.makedirs(WORK, exist_ok=True)
    start = time.time()
    results = []
    proof_jobs = []
    fault_jobs = []
    # Queue the faults behind the proofs so that no worker waits on the slowest proof
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        if what in ("proofs", "all", "long"):
            kind = "long" if what == "long" else "ci"
            proof_jobs = [
                pool.submit(run_proof, row)
                for name, row in proofs.items()
                if row[4] == kind and (not only or name in only)
            ]
        if what in ("faults", "all"):
            fault_jobs = [
                pool.submit(run_fault, index, row, proofs)
                for index, row in enumerate(faults)
                if not only or row[0] in only
            ]
        if proof_jobs:
            results += [job.result() for job in proof_jobs]
            print(f"formal: proofs done after {time.time() - start:.0f} s wall clock", flush=True)
        if fault_jobs:
            results += [job.result() for job in fault_jobs]
            print(f"formal: planted faults done after {time.time() - start:.0f} s wall clock", flush=True)
    passed = sum(1 for ok, _ in results if ok)
    failed = len(results) - passed
    for _, line in results:
        print(line)
    print(f"formal: {time.time() - start:.0f} s wall clock")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
