#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to its own copy of the tree and run the row's test there."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
WAIVED = "dv/mutants/waived.txt"
MOVED = "dv/mutants/moved.txt"
OPTIMIZED = "dv/mutants/optimized.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# A failing run is a kill only when the testbench itself said so: a check, an
# assertion or its cycle watchdog. A simulator that crashes or never settles is not.
CHECK_FAILED = re.compile(
    r"^(ERROR|FAIL|MISMATCH)|%Fatal|%Error:.*Assertion|Assertion failed|mismatch|time-?out|"
    r"[1-9]\d* errors", re.I | re.M)
NOT_A_CHECK = re.compile(
    r"didn't converge|Segmentation fault|core dumped|Aborted|terminate called|Internal Error",
    re.I)
RUNNING = set()
MAKE_ERROR = re.compile(r"^make(\[\d+\])?: \*\*\* \[(?:[^\]:]*:\d+: )?([^\]]+)\] Error", re.M)


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle.read().splitlines():
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"unparsed table line: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def tree_files():
    listed = subprocess.run(["git", "ls-files", "-co", "--exclude-standard", "-z"], cwd=ROOT,
                            check=True, capture_output=True, text=True).stdout.split("\0")
    return [f for f in listed if f and not f.startswith("build/") and
            os.path.isfile(os.path.join(ROOT, f))]


def copy_tree(files, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    for name in files:
        target = os.path.join(dest, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)


def apply(row, dest, moved):
    """Put the new text on the row's line. Returns (line, note): line is None if the text is
    gone, 0 if the row's line can't be told apart, else the line used."""
    path = os.path.join(dest, row["file"])
    if not os.path.exists(path):
        return None, ""
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None, ""

    # a pinned row takes the occurrence under its anchor and nothing else
    if row["id"] in moved:
        anchor = moved[row["id"]]
        pinned = [n for n in hits if line_above(lines, n) == anchor]
        if len(pinned) != 1:
            return 0, f"{len(pinned)} of {len(hits)} occurrences follow the pinned line"
        at = pinned[0]
    elif int(row["line"]) in hits:
        at = int(row["line"])
    elif len(hits) == 1:
        at = hits[0]
    else:
        return 0, "text on several lines, none in moved.txt"

    indent = lines[at - 1][:len(lines[at - 1]) - len(lines[at - 1].lstrip())]
    lines[at - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return at, ""


def line_above(lines, number):
    """Text of the nearest nonblank line above line number, stripped."""
    for text in reversed(lines[:number - 1]):
        if text.strip():
            return text.strip()
    return ""


def read_moved(path):
    moved = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(M\d+)\s+after\s+"(.+?)"\s+#\s*\S', text)
            if not match:
                sys.exit(f'{path}:{number}: not \'<id> after "<line above>"  # reason\': {text}')
            if match.group(1) in moved:
                sys.exit(f"{path}:{number}: {match.group(1)} pinned twice")
            moved[match.group(1)] = match.group(2).strip()
    return moved


STOP_RETRIES = 2

# The C++ of a mutant's model is compiled without optimization, except in the units of
# optimized.txt. Where the build is most of a run, -O0 cuts it by up to five times, and what
# the model computes is the same.
# MODEL_OPT is where a unit's makefile sets flags of its own, which would otherwise override
# these.
O0 = "-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
FAST_BUILD = f"VERILATOR='verilator {O0}' MODEL_OPT='{O0}'"


def run_test(command, cwd, timeout, log_path, extra):
    """Run a test command in a copy. Returns (status, seconds) with status pass, fail,
    no build, timeout or stopped, and leaves the output in log_path."""
    start = time.time()
    # a mutant copy is built without coverage, also when make ci runs the tests with it
    env = {name: value for name, value in os.environ.items()
           if name not in ("COVERAGE", "DVTOP_COVDIR")}

    # A run killed by a signal from outside, which is how the kernel or a memory guard ends
    # the largest process when memory runs out, says nothing about the mutant. It is started
    # again after a minute, at most twice, and then reported as stopped.
    for attempt in range(1 + STOP_RETRIES):
        if attempt:
            time.sleep(60)
        with open(log_path, "a" if attempt else "w") as log:
            if attempt:
                log.write(f"\n--- stopped by signal {-code}, started again\n")
                log.flush()
            process = subprocess.Popen(["bash", "-c", f"{command} BUILD=build {extra}"],
                                       cwd=cwd, stdout=log, env=env,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            RUNNING.add(process.pid)
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "timeout", time.time() - start
            finally:
                RUNNING.discard(process.pid)
        if code >= 0:
            break
    seconds = time.time() - start
    if code < 0:
        return "stopped", seconds
    if code == 0:
        return "pass", seconds
    with open(log_path) as log:
        output = log.read()
    failed = MAKE_ERROR.findall(output)
    target = command.split()[-1]
    if not failed or any(name != target for _, name in failed):
        return "no build", seconds
    return "fail", seconds


def classify_failure(dest, log_path):
    """killed when a testbench check, assertion or watchdog fired, else error."""
    with open(log_path, errors="replace") as handle:
        make_output = handle.read()
    sim_output = ""
    for folder, _, names in os.walk(os.path.join(dest, "build")):
        for name in names:
            if name.endswith(".log") and not name.startswith("build"):
                with open(os.path.join(folder, name), errors="replace") as handle:
                    sim_output += handle.read()
    crash = NOT_A_CHECK.search(make_output + sim_output)
    if crash:
        return "error", crash.group(0)
    check = CHECK_FAILED.search(sim_output)
    if not check:
        return "error", "no check message"
    line_start = sim_output.rfind("\n", 0, check.start()) + 1
    line_end = sim_output.find("\n", check.start())
    return "killed", sim_output[line_start:line_end if line_end >= 0 else None].strip()


def stop(signum, _frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    # leave at once: a normal exit waits for the pool, which would start the queued rows
    os._exit(128 + signum)


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="comma-separated units, default all")
    parser.add_argument("--units-file", help="file with one unit per line")
    parser.add_argument("--ids", help="comma-separated row ids")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    # Every unit test ends at its first failing run, so the limit only guards against a hang,
    # which the testbenches' cycle watchdogs catch first.
    parser.add_argument("--timeout", type=int, default=3600,
                        help="wall-clock seconds per row")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--waived", default=os.path.join(ROOT, WAIVED),
                        help="rows whose survival is waived, one id and its reason per line")
    parser.add_argument("--moved", default=os.path.join(ROOT, MOVED),
                        help="rows whose text stands on several lines, with the line above it")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--optimized", action="store_true",
                        help="compile every model with the test's own C++ optimization")
    parser.add_argument("--optimized-units", default=os.path.join(ROOT, OPTIMIZED),
                        help="units whose models keep the test's own C++ optimization")
    args = parser.parse_args()
    with open(args.optimized_units) as handle:
        optimized = {line.split("#")[0].strip() for line in handle} - {""}

    def flags(unit):
        return "" if args.optimized or unit in optimized else FAST_BUILD

    rows = read_table(args.table)
    with open(args.waived) as handle:
        waived = {line.split("#")[0].strip() for line in handle} - {""}
    moved = read_moved(args.moved)
    unknown = sorted(set(moved) - {r["id"] for r in rows})
    if unknown:
        sys.exit(f"{args.moved}: no table row {', '.join(unknown)}")
    units = None
    if args.units:
        units = set(args.units.split(","))
    if args.units_file:
        with open(args.units_file) as handle:
            units = {line.split("#")[0].strip() for line in handle} - {""}
    unknown = sorted(optimized - {r["unit"] for r in rows})
    if unknown:
        sys.exit(f"{args.optimized_units}: no table row of unit {', '.join(unknown)}")
    if units is not None:
        rows = [r for r in rows if r["unit"] in units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    if not rows:
        sys.exit("no rows selected")
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit("duplicate row ids in the table")

    os.makedirs(args.out, exist_ok=True)
    files = tree_files()

    tests = {(r["unit"], r["test"]) for r in rows}
    if len({unit for unit, _ in tests}) != len(tests):
        sys.exit("the rows of one unit name different tests")

    def run_row(row):
        dest = os.path.join(args.out, row["id"])
        copy_tree(files, dest)
        at, why = apply(row, dest, moved)
        if at is None:
            shutil.rmtree(dest)
            return row, "line gone", "", 0.0
        if at == 0:
            shutil.rmtree(dest)
            return row, "ambiguous line", why, 0.0
        note = "" if at == int(row["line"]) else f"now line {at}"
        log_path = os.path.join(args.out, f"{row['id']}.log")
        result, spent = run_test(row["test"], dest, args.timeout, log_path, flags(row["unit"]))
        outcome = {"pass": "survived", "no build": "no build", "timeout": "timeout",
                   "stopped": "stopped"}.get(result)
        if result == "pass" and row["id"] in waived:
            outcome = "survived, waived"
        if result == "fail":
            outcome, note = classify_failure(dest, log_path)
            where = "" if at == int(row["line"]) else f"now line {at}:"
            note = " ".join(filter(None, [where, note]))
        if not args.keep:
            shutil.rmtree(dest)
        return row, outcome, note, spent

    # No unmutated run here: the unit tests of the same CI run test the tree. The first row of
    # every unit starts at once, and the unit's other rows when it has ended, so that they take
    # the objects it compiled from ccache. The units of optimized.txt have the longest runs and
    # start first, then the units with most rows.
    rows_of = {}
    for row in rows:
        rows_of.setdefault(row["unit"], []).append(row)
    units_in_order = sorted(rows_of, key=lambda unit: (unit not in optimized, -len(rows_of[unit])))
    results = []
    with ThreadPoolExecutor(args.jobs) as pool:
        pending = {pool.submit(run_row, rows_of[unit][0]): True for unit in units_in_order}
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                first = pending.pop(future)
                row, outcome, note, spent = future.result()
                results.append((row, outcome, note, spent))
                build = "-O0" if flags(row["unit"]) else "own flags"
                print(f"{row['id']} {row['unit']} ({build}) {outcome} ({spent / 60:.1f} min)",
                      flush=True)
                if first:
                    for other in rows_of[row["unit"]][1:]:
                        pending[pool.submit(run_row, other)] = False
    order = {row["id"]: number for number, row in enumerate(rows)}
    results.sort(key=lambda result: order[result[0]["id"]])

    print()
    print(f"{'id':6} {'unit':8} {'class':8} {'operator':22} {'outcome':22} {'min':>5}  where")
    for row, outcome, note, spent in results:
        where = f"{row['file']}:{row['line']}" + (f" ({note[:70]})" if note else "")
        print(f"{row['id']:6} {row['unit']:8} {row['class']:8} {row['operator']:22} "
              f"{outcome:22} {spent / 60:5.1f}  {where}")
    total = sum(s for *_, s in results)
    print(f"run time {total / 60:.1f} min summed over runs")
    for unit in units_in_order:
        spent = [s for row, _, _, s in results if row["unit"] == unit]
        print(f"unit {unit}: {len(spent)} rows, {sum(spent) / 60:.1f} min summed, "
              f"longest {max(spent) / 60:.1f} min")

    killed = sum(o in ("killed", "survived, waived") for _, o, _, _ in results)
    gone = sum(o in ("no build", "line gone") for _, o, _, _ in results)
    failed = len(results) - killed - gone
    if gone:
        print(f"{gone} rows did not build or lost their line; they leave the table")
    print(f"{killed} passed, {failed} failed")
    sys.exit(0 if killed == len(results) else 1)


if __name__ == "__main__":
    main()
