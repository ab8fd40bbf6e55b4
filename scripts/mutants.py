#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: pick lines with shuf across the units listed in dv/mutants/units.tsv,
half of each unit's share in control logic, choose each line's fault from a
fixed operator list, and append the rows to dv/mutants/table.tsv. Rows already
in the table are kept; a later draw only adds rows.
draw --since COMMIT --rows N --seed NAME draws N rows on the code lines of
rtl/*.v added or changed since COMMIT, shared among the units in proportion
to their changed lines, half of them in control logic, with shuf reading a
random stream made from NAME. The seed and base go in a comment of the table.

run: apply each mutant of an enabled unit to a copy of the tree and run the
test named in its row. Unit names or mutant ids after run select rows. A row's line is found at its number, or else as the
single line of the file that reads as its old text; a row whose text is gone
or on several lines is reported GONE. Each row ends as one of three answers,
each counted as passed: killed (the test fails on its own checks), equivalent
(it survives and dv/mutants/equivalent.tsv gives the reason, naming the runs
of dv/mutants/equiv/equiv.tsv that show it), or waived (dv/mutants/waivers.tsv
gives the reason, at most two rows, and the mutant is not run). A survivor
without an answer, an equivalent row that a test kills, a build error, a line
that is gone or a wall-clock time-out fails the run.

check: report for every row whether its line is where the table says, has
moved, or is GONE, without running anything.

equiv: run the equivalence checks of dv/mutants/equiv/equiv.tsv (eqy, or an
sby miter of the mutant copy against the original unit) and compare each
result with the one recorded there. The arguments select rows by mutant id
or by run file.

Each test and each equivalence run starts in its own process group. At its
time-out that group, and every group that a process below it started, is
ended (SIGTERM, then SIGKILL after a grace period), so no simulator or
solver below make, sby or eqy keeps running.
MUTANT_TIMEOUT_S and EQUIV_TIMEOUT_S override the time-outs in seconds, and
MUTANT_JOBS the number of mutants run at once.
"""

import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
UNITS = os.path.join(ROOT, "dv", "mutants", "units.tsv")
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
EQUIV = os.path.join(ROOT, "dv", "mutants", "equiv")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TIMEOUT_S = int(os.environ.get("MUTANT_TIMEOUT_S", "900"))
EQUIV_TIMEOUT_S = int(os.environ.get("EQUIV_TIMEOUT_S", "3600"))
GRACE_S = 10
MAX_WAIVERS = 2

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
    (r"(?<=\s)<(?=\s)", ">="),
    (r"(?<=\s)>(?=\s)", "<="),
    (r"(?<=\s)>=(?=\s)", "<"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(
    r"\b(if|case|valid|ready|adv|advance|state|busy|hold|stall|ack|count|full|open|sop|eop|drop|keep)\b"
    r"|_valid|_ready|_en\b|_state|_count|_busy|_hold|_open"
)
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|wire\b\s*\[?[^=]*;|reg\b)")


def process_groups(leader):
    """Collect the process groups of leader and of every process below it.

    sby and eqy start each engine in a process group of its own, so ending
    only the leader's group could leave a solver running.
    """
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        children.setdefault(int(fields[1]), []).append((int(entry), int(fields[2])))
    groups = {leader}
    stack = [leader]
    while stack:
        for child, group in children.get(stack.pop(), []):
            groups.add(group)
            stack.append(child)
    groups.discard(os.getpgrp())
    return groups


def signal_groups(groups, sig):
    """Send sig to every group and return the groups that still exist."""
    alive = set()
    for group in groups:
        try:
            os.killpg(group, sig)
            alive.add(group)
        except ProcessLookupError:
            pass
    return alive


def end_group(proc):
    """End proc's process group and the groups below it: SIGTERM, then SIGKILL after GRACE_S."""
    groups = process_groups(proc.pid)
    for sig in (signal.SIGTERM, signal.SIGKILL):
        groups = signal_groups(groups, sig)
        deadline = time.monotonic() + GRACE_S
        while groups and time.monotonic() < deadline:
            time.sleep(0.2)
            proc.poll()
            groups = signal_groups(groups, 0)
        if not groups:
            break
    proc.wait()


def run_group(command, cwd, log, timeout):
    """Run command in a process group of its own with output to log; None on a time-out."""
    with open(log, "w") as handle:
        proc = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_group(proc)
            return None
        except BaseException:
            end_group(proc)
            raise


def read_tsv(path):
    if not os.path.exists(path):
        return []
    rows = []
    with open(path) as handle:
        for raw in handle:
            if not raw.strip() or raw.startswith("#"):
                continue
            rows.append(raw.rstrip("\n").split("\t"))
    return rows


def random_source(seed, name):
    """Write a byte stream made from seed and name for shuf --random-source.

    Each call of shuf gets its own stream, so one pick does not repeat the
    bytes of another.
    """
    handle = tempfile.NamedTemporaryFile(prefix="shuf_", delete=False)
    for block in range(4096):
        handle.write(hashlib.sha256(f"{seed}:{name}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, seed=None, name=""):
    if not items or count <= 0:
        return []
    command = ["shuf", "-n", str(count)]
    source = random_source(seed, name) if seed is not None else None
    if source:
        command.append(f"--random-source={source}")
    try:
        proc = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    finally:
        if source:
            os.unlink(source)
    return [line for line in proc.stdout.split("\n") if line]


def changed_lines(base):
    """Map each rtl/*.v file to the numbers of its code lines added or changed since base."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", base, "--", "rtl/"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout
    found = {}
    path = None
    number = 0
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            name = text[4:]
            path = name[2:] if name.startswith("b/") and re.fullmatch(r"rtl/[^/]+\.v", name[2:]) else None
        elif text.startswith("@@"):
            number = int(re.match(r"@@ -\S+ \+(\d+)", text).group(1))
        elif text.startswith("+") and path:
            if code_of(text[1:]).strip():
                found.setdefault(path, set()).add(number)
            number += 1
    return found


def code_of(text):
    """Drop the comments of one line."""
    return re.sub(r"/\*.*?\*/", "", text).split("//")[0]


def spread(weights, total):
    """Share total among the keys in proportion to weights, largest remainders first."""
    whole = sum(weights.values())
    if not whole:
        return {key: 0 for key in weights}
    exact = {key: total * weight / whole for key, weight in weights.items()}
    share = {key: int(value) for key, value in exact.items()}
    order = sorted(weights, key=lambda key: (-(exact[key] - share[key]), list(weights).index(key)))
    for key in order[: total - sum(share.values())]:
        share[key] += 1
    return share


def candidates(files):
    found = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(text):
                    continue
                if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(code) else "data"
                    found.append((path, number, kind, text.rstrip("\n")))
    return found


def unit_files(globs):
    files = []
    for pattern in globs:
        files += sorted(
            os.path.relpath(os.path.join(dirpath, name), ROOT)
            for dirpath, _, names in os.walk(os.path.join(ROOT, "rtl"))
            for name in names
            if re.fullmatch(pattern, name)
        )
    return files


def draw_options(arguments):
    options = {}
    while arguments:
        flag = arguments.pop(0)
        if flag not in ("--since", "--rows", "--seed") or not arguments:
            sys.exit("usage: mutants.py draw [--since COMMIT --rows N --seed NAME]")
        options[flag[2:]] = arguments.pop(0)
    if options and set(options) != {"since", "rows", "seed"}:
        sys.exit("draw: --since, --rows and --seed go together")
    return options


def draw(arguments):
    options = draw_options(arguments)
    units = read_tsv(UNITS)
    table = read_tsv(TABLE)
    taken = {(row[3], row[4]) for row in table}
    next_id = max([int(row[0][1:]) for row in table] + [0]) + 1
    seed = options.get("seed")
    need_of = {}
    limit = None
    if options:
        limit = changed_lines(options["since"])
        weights = {}
        for unit, _, _, *globs in units:
            weights[unit] = sum(len(limit.get(path, ())) for path in unit_files(globs))
            print(f"draw: {unit} has {weights[unit]} changed code lines since {options['since']}")
        need_of = spread(weights, int(options["rows"]))
    else:
        for unit, share, _, *_ in units:
            need_of[unit] = int(share) - sum(1 for row in table if row[1] == unit)

    # Split each unit's rows into control and data
    split = {unit: [need // 2, need // 2] for unit, need in need_of.items() if need > 0}
    odd = [unit for unit, need in need_of.items() if need > 0 and need % 2]
    if options:
        # Give the odd rows alternately to control and data, so exactly half the whole draw is control
        extra = (sum(need_of.values()) + 1) // 2 - sum(pair[0] for pair in split.values())
        for position, unit in enumerate(odd):
            split[unit][0 if position < extra else 1] += 1
    else:
        for unit in odd:
            split[unit][0] += 1

    added = []
    for unit, _, test, *globs in units:
        if unit not in split:
            continue
        pool = [c for c in candidates(unit_files(globs)) if (c[0], str(c[1])) not in taken]
        if limit is not None:
            pool = [c for c in pool if c[1] in limit.get(c[0], ())]
        for kind, count in zip(("control", "data"), split[unit]):
            keyed = {f"{c[0]}:{c[1]}": c for c in pool if c[2] == kind}
            picked = shuf(sorted(keyed), count, seed, f"{unit}:{kind}")
            if len(picked) < count:
                print(f"draw: {unit} has {len(keyed)} {kind} lines for {count} rows")
            for key in picked:
                path, number, _, text = keyed[key]
                code = text.split("//")[0]
                options_here = [f"{index}" for index, (pattern, _) in enumerate(OPERATORS) if re.search(pattern, code)]
                pattern, replacement = OPERATORS[int(shuf(options_here, 1, seed, key)[0])]
                new = text.replace(code, re.sub(pattern, replacement, code, count=1))
                row = [f"M{next_id:02d}", unit, kind, path, str(number), text, new, test]
                next_id += 1
                added.append(row)
                taken.add((path, str(number)))
    with open(TABLE, "a") as handle:
        if not table:
            handle.write("# " + "\t".join(COLUMNS) + "\n")
        if options and added:
            handle.write(
                f"# draw --since {options['since']} --rows {options['rows']} --seed {seed}: "
                f"{added[0][0]} to {added[-1][0]}\n"
            )
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(added)} rows added, {len(table) + len(added)} in the table")


def locate(lines, number, old):
    """Find a row's line: at its number, else the single line that reads as its old text."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index] == old:
        return index, ""
    hits = [position for position, text in enumerate(lines) if text == old]
    if len(hits) == 1:
        return hits[0], ""
    if not hits:
        return None, "the old text is no longer in the file"
    return None, f"the old text is on {len(hits)} lines"


def where(row):
    """Report where a row's old text is now: same line, moved, or GONE."""
    ident, _, _, path, number, old, _, _ = row
    target = os.path.join(ROOT, path)
    if not os.path.exists(target):
        return ident, "GONE", f"{path} is no longer in the tree"
    with open(target) as handle:
        lines = handle.read().split("\n")
    index, note = locate(lines, int(number), old)
    if index is None:
        return ident, "GONE", note
    if index + 1 == int(number):
        return ident, "SAME", f"{path}:{number}"
    return ident, "MOVED", f"{path}:{number} is now line {index + 1}"


def check():
    rows = read_tsv(TABLE)
    gone = 0
    for row in rows:
        ident, result, note = where(row)
        gone += result == "GONE"
        print(f"{result} mutant {ident} {note}")
    print(f"{len(rows) - gone} found, {gone} gone")
    return 0



def equiv(idents):
    """Run the equivalence runs of dv/mutants/equiv/equiv.tsv for the given mutants."""
    table = {row[0]: row for row in read_tsv(TABLE)}
    runs = [row for row in read_tsv(os.path.join(EQUIV, "equiv.tsv")) if not idents or {row[0], row[2]} & idents]
    good = bad = 0
    for ident, tool, run_file, task, _, expected, _, meaning in runs:
        row = table[ident]
        path, number, old, new = row[3], row[4], row[5], row[6]
        work = os.path.join(WORK, f"equiv_{os.path.splitext(run_file)[0]}_{task.strip('-') or tool}")
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gold"))
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gate"))
        for name in os.listdir(EQUIV):
            if not name.endswith(".tsv"):
                shutil.copy(os.path.join(EQUIV, name), work)
        target = os.path.join(work, "gate", os.path.basename(path))
        with open(target) as handle:
            lines = handle.read().split("\n")
        index, note = locate(lines, int(number), old)
        if index is None:
            bad += 1
            print(f"FAIL equiv {ident} {task}: {note}")
            continue
        lines[index] = new
        text = "\n".join(lines)
        with open(target, "w") as handle:
            handle.write(text)
        # A renamed copy lets a miter hold the original and the mutant side by side
        stem = os.path.splitext(os.path.basename(path))[0]
        renamed = re.sub(rf"\bmodule {stem}\b", f"module {stem}_{ident.lower()}", text)
        with open(os.path.join(work, "gate", f"{stem}_{ident.lower()}.v"), "w") as handle:
            handle.write(renamed)
        if tool == "eqy":
            command = ["eqy", "-j", "2", "-f", run_file]
        else:
            command = ["sby", "-f", run_file] + ([] if task == "-" else [task])
        print(f"equiv: {ident} {tool} {run_file} {task} started", flush=True)
        log = os.path.join(work, "run.log")
        begin = time.monotonic()
        returncode = run_group(command, work, log, EQUIV_TIMEOUT_S)
        spent = f"after {time.monotonic() - begin:.0f} s"
        if returncode is None:
            bad += 1
            print(f"FAIL equiv {ident} {run_file} {task} stopped at the {EQUIV_TIMEOUT_S} s time-out, expected {expected}")
            continue
        done = re.search(r"DONE \((\w+), rc=\d+\)", open(log, errors="replace").read())
        status = done.group(1) if done else "ERROR"
        if status == expected:
            good += 1
            print(f"PASS equiv {ident} {run_file} {task} ended {status} as expected {spent}: {meaning}")
        else:
            bad += 1
            print(f"FAIL equiv {ident} {run_file} {task} ended {status} {spent}, expected {expected}")
    print(f"{good} passed, {bad} failed")
    return 0 if bad == 0 else 1


def run_one(row):
    ident, unit, kind, path, number, old, new, test = row
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "obj_dir"))
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index, note = locate(lines, int(number), old)
    if index is None:
        return ident, "GONE", note
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    entry = []
    for name in sorted(os.listdir(os.path.join(copy, "dv", "lists"))):
        with open(os.path.join(copy, "dv", "lists", name)) as handle:
            entry += [line.split() for line in handle if line.split() and line.split()[0] == test]
    if not entry:
        return ident, "NOTEST", f"test {test} is in no list of dv/lists"
    _, directory, *args = entry[0]
    log = os.path.join(WORK, f"{ident}.log")
    command = ["make", "--no-print-directory", "-C", os.path.join(copy, directory), "run", *args]
    returncode = run_group(command, None, log, TIMEOUT_S)
    if returncode is None:
        return ident, "TIMEOUT", f"wall-clock time-out after {TIMEOUT_S} s, not a kill"
    text = open(log, errors="replace").read()
    if returncode == 0:
        return ident, "SURVIVED", ""
    # GNU timeout in a test's run rule ends with status 124, which make reports
    if re.search(r"\] Error 124$", text, re.M):
        return ident, "TIMEOUT", "the test's own wall-clock time-out fired, not a kill"
    # SIGKILL comes from outside the test, most often from the kernel when memory runs out
    if re.search(r"\] Error 137$", text, re.M):
        return ident, "SIGKILL", "the test was killed from outside (status 137), not a kill"
    # A simulation that started and stopped on a check is a kill; anything
    # else that failed never ran
    ran = re.search(r"^\[\d+\] |Assertion failed|Verilog \$(stop|fatal)|^FAIL|S i m u l a t i o n", text, re.M)
    if not ran:
        return ident, "BUILD", "the mutant does not build"
    shutil.rmtree(copy, ignore_errors=True)
    return ident, "KILLED", ""


def answers():
    """Read the waivers and the equivalent rows, each with its reason and recorded runs.

    Returns (waived, equivalent, problems): a row may be waived or shown
    equivalent but not both, at most MAX_WAIVERS rows are waived, and every
    equivalent row names at least one run of equiv/equiv.tsv that ends PASS.
    """
    waived = {row[0]: row[1] for row in read_tsv(WAIVERS)}
    runs = {}
    for ident, tool, run_file, task, _, expected, _, _ in read_tsv(os.path.join(EQUIV, "equiv.tsv")):
        runs.setdefault(ident, []).append((f"{run_file}" + ("" if task == "-" else f" task {task}"), expected))
    equivalent = {}
    problems = []
    for ident, reason in read_tsv(EQUIVALENT):
        passed = [name for name, expected in runs.get(ident, []) if expected == "PASS"]
        if not passed:
            problems.append(f"{ident} is listed as equivalent but equiv/equiv.tsv records no run of it that passes")
        equivalent[ident] = (reason, runs.get(ident, []))
    for ident in sorted(set(waived) & set(equivalent)):
        problems.append(f"{ident} is both waived and listed as equivalent")
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVERS} may be")
    return waived, equivalent, problems


def run():
    enabled = {row[0] for row in read_tsv(os.path.join(ROOT, "dv", "mutants", "enabled.tsv"))}
    only = set(sys.argv[2:])
    rows = [row for row in read_tsv(TABLE) if row[1] in enabled and (not only or {row[0], row[1]} & only)]
    waived, equivalent, problems = answers()
    os.makedirs(WORK, exist_ok=True)
    # One mutant per core, but at most one per 2 GB of memory
    with open("/proc/meminfo") as handle:
        memory = int(handle.readline().split()[1]) // (2 * 1024 * 1024)
    jobs = int(os.environ.get("MUTANT_JOBS", "0")) or max(1, min(os.cpu_count() or 2, memory))
    begin = time.monotonic()
    count = {"killed": 0, "equivalent": 0, "waived": 0}
    failed = 0
    for problem in problems:
        failed += 1
        print(f"FAIL mutant table: {problem}")
    for row in [row for row in rows if row[0] in waived]:
        count["waived"] += 1
        print(f"PASS mutant {row[0]} waived, not run: {waived[row[0]]}")
    rows = [row for row in rows if row[0] not in waived]
    print(f"run: {len(rows)} mutants on {jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, result, note in pool.map(run_one, rows):
            if result == "KILLED" and ident in equivalent:
                failed += 1
                print(f"FAIL mutant {ident} killed, although it is listed as equivalent: {equivalent[ident][0]}")
            elif result == "KILLED":
                count["killed"] += 1
                print(f"PASS mutant {ident} killed")
            elif result == "SURVIVED" and ident in equivalent:
                reason, recorded = equivalent[ident]
                named = "; ".join(f"{name} expected {expected}" for name, expected in recorded)
                count["equivalent"] += 1
                print(f"PASS mutant {ident} survived and is equivalent ({named}): {reason}")
            elif result == "SURVIVED":
                failed += 1
                print(f"FAIL mutant {ident} survived, and no test, proof or waiver answers it")
            else:
                failed += 1
                print(f"FAIL mutant {ident} {result} {note}")
    passed = sum(count.values())
    print(
        f"{passed} passed, {failed} failed, 0 skipped ({count['killed']} killed, "
        f"{count['equivalent']} equivalent, {count['waived']} waived) after {time.monotonic() - begin:.0f} s"
    )
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) < 2 or sys.argv[1] not in ("draw", "run", "check", "equiv"):
        print("usage: mutants.py draw [--since COMMIT --rows N --seed NAME] | run [unit or id ...] | check | equiv [id or run file ...]")
        sys.exit(2)
    if sys.argv[1] == "equiv":
        sys.exit(equiv(set(sys.argv[2:])))
    if sys.argv[1] == "check":
        sys.exit(check())
    if sys.argv[1] == "draw":
        draw(sys.argv[2:])
        sys.exit(0)
    sys.exit(run())
