#!/usr/bin/env python3
"""Run the mutants of mutants.tsv: the rows of a unit share one copy of the tree, in which every
row's line is a schema that takes the row's new text when the copy's selection names the row."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
WAIVED = "dv/mutants/waived.txt"
MOVED = "dv/mutants/moved.txt"
OPTIMIZED = "dv/mutants/optimized.txt"
CASES = "dv/mutants/cases.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# A failing run is a kill only when the testbench itself said so: a check, an
# assertion or its cycle watchdog. A simulator that crashes or never settles is not.
CHECK_FAILED = re.compile(
    r"^(ERROR|FAIL|MISMATCH)|%Fatal|%Error:.*Assertion|Assertion failed|mismatch|time-?out|"
    r"[1-9]\d* errors", re.I | re.M)
NOT_A_CHECK = re.compile(
    r"didn't converge|Segmentation fault|core dumped|Aborted|terminate called|Internal Error|"
    r"mutant selection file",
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


def locate(row, lines, moved):
    """Line of the row's old text in lines. Returns (line, note): line is None if the text is
    gone, 0 if the row's line can't be told apart, else the line used."""
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None, ""

    # a pinned row takes the occurrence under its anchor and nothing else
    if row["id"] in moved:
        anchor = moved[row["id"]]
        pinned = [n for n in hits if line_above(lines, n) == anchor]
        if len(pinned) != 1:
            return 0, f"{len(pinned)} of {len(hits)} occurrences follow the pinned line"
        return pinned[0], ""
    if int(row["line"]) in hits:
        return int(row["line"]), ""
    if len(hits) == 1:
        return hits[0], ""
    return 0, "text on several lines, none in moved.txt"


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def indented(original, text):
    return original[:len(original) - len(original.lstrip())] + text


def apply(row, dest, moved):
    """Put the new text on the row's line of the copy, as locate() answers."""
    path = os.path.join(dest, row["file"])
    if not os.path.exists(path):
        return None, ""
    lines = read_lines(path)
    at, why = locate(row, lines, moved)
    if at:
        lines[at - 1] = indented(lines[at - 1], row["new"])
        write_lines(path, lines)
    return at, why


# Schema of one row
#
# The selection is read once, by a package variable's initializer, before any process or
# continuous assignment is evaluated, and never changes in a run.
SELECTION = "ev_mutant_pkg::selected"
SELECTION_PACKAGE = """`ifndef EV_MUTANT_PKG
`define EV_MUTANT_PKG
package ev_mutant_pkg;
  function automatic int unsigned read_selection();
    int file;
    int unsigned row;
    file = $fopen("{path}", "r");
    if (file == 0) $fatal(1, "mutant selection file {path} missing");
    if ($fscanf(file, "%d", row) != 1) $fatal(1, "mutant selection file {path} unreadable");
    $fclose(file);
    return row;
  endfunction
  int unsigned selected = read_selection();
endpackage
`endif"""
LVALUE = r"[A-Za-z_]\w*(?:\s*(?:\[[^\]]*\]|\.[A-Za-z_]\w*))*"
ASSIGN = re.compile(rf"^assign\s+({LVALUE})\s*=\s*(.+);$")
STATEMENT = re.compile(rf"^({LVALUE})\s*(<=|=)\s*(.+);$")
CONDITION = re.compile(r"^((?:end\s+else\s+)?if\s*)\(")


def closing(text, start):
    """Index of the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def arguments(text):
    """Text split at its commas outside any brackets."""
    pieces, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if char == "," and depth == 0:
            pieces.append(text[start:index])
            start = index + 1
    return pieces + [text[start:]]


def schema(old, new, row_number):
    """The line that acts as new when row_number is selected and as old otherwise, or None."""
    chosen = f"{SELECTION} == {row_number}"

    # Both sides are cast to the left side's type, so that each is sized and signed exactly as
    # it was alone. Without the cast, a fill literal or a narrower expression in one arm of the
    # ternary would change the width or signedness at which the other arm is evaluated.
    old_match, new_match = ASSIGN.match(old), ASSIGN.match(new)
    if old_match and new_match:
        if old_match.group(1) != new_match.group(1):
            return None
        target = old_match.group(1)
        cast = f"type({target})'"
        return (f"assign {target} = ({chosen}) ? {cast}({new_match.group(2)}) : "
                f"{cast}({old_match.group(2)});")

    # A procedural statement keeps its own form in each branch
    old_match, new_match = STATEMENT.match(old), STATEMENT.match(new)
    if old_match and new_match:
        if old_match.groups()[:2] != new_match.groups()[:2]:
            return None
        return f"begin if ({chosen}) {new} else {old} end"

    # A condition is reduced to one bit on each side, again so that neither side sizes the other
    old_match, new_match = CONDITION.match(old), CONDITION.match(new)
    if old_match and new_match and old_match.group(1) == new_match.group(1):
        old_end = closing(old, old_match.end() - 1)
        new_end = closing(new, new_match.end() - 1)
        if old_end is None or new_end is None or old[old_end:] != new[new_end:]:
            return None
        old_condition = old[old_match.end():old_end]
        new_condition = new[new_match.end():new_end]
        return (f"{old_match.group(1)}(({chosen}) ? |({new_condition}) : |({old_condition}))"
                f"{old[old_end + 1:]}")

    # An argument list: one whole argument, a plain signal, forced to zero. '0 is cast to the
    # signal's type, and the selected argument then widens to the formal as the signal does.
    old_pieces, new_pieces = arguments(old), arguments(new)
    changed = [i for i, (a, b) in enumerate(zip(old_pieces, new_pieces)) if a != b]
    if len(old_pieces) > 1 and len(old_pieces) == len(new_pieces) and len(changed) == 1:
        signal, forced = old_pieces[changed[0]], new_pieces[changed[0]]
        if re.fullmatch(rf"\s*{LVALUE}\s*", signal) and forced.strip() == "'0":
            lead = forced[:len(forced) - len(forced.lstrip())]
            new_pieces[changed[0]] = (f"{lead}(({chosen}) ? type({signal.strip()})'('0) : "
                                      f"{signal.strip()})")
            return ",".join(new_pieces)
    return None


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


def read_cases(path):
    """Make variables of rows whose run takes only the cases that reach the row's line."""
    cases = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(M\d+)\s+((?:[A-Z][A-Z0-9_]*=[\w,.:-]+\s+)+)#\s*\S", text)
            if not match:
                sys.exit(f"{path}:{number}: not '<id> NAME=value ...  # reason': {text}")
            if match.group(1) in cases:
                sys.exit(f"{path}:{number}: {match.group(1)} listed twice")
            # the build of a copy is shared by its rows, so a row may set only what its runs read
            names = re.findall(r"([A-Z][A-Z0-9_]*)=", match.group(2))
            if not all(name.endswith(("_INSTRS", "_SEEDS", "_RUNS")) for name in names):
                sys.exit(f"{path}:{number}: only *_INSTRS, *_SEEDS and *_RUNS may be set")
            cases[match.group(1)] = match.group(2).strip()
    return cases


STOP_RETRIES = 2

# The C++ of a mutant's model is compiled without optimization, except in the units of
# optimized.txt. Where the build is most of a run, -O0 cuts it by up to five times, and what
# the model computes is the same.
# MODEL_OPT is where a unit's makefile sets flags of its own, which would otherwise override
# these.
O0 = "-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
FAST_BUILD = f"VERILATOR='verilator {O0}' MODEL_OPT='{O0}'"


def run_test(command, cwd, timeout, log_path, extra):
    """Run a test command in a copy. Returns (status, seconds, CPU seconds) with status pass,
    fail, no build, timeout or stopped, and leaves the output in log_path."""
    start = time.time()
    cpu = 0.0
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

            # wait4 gives the CPU time of the whole process tree of the run
            expired = threading.Event()
            timer = threading.Timer(timeout, expire, (process.pid, expired))
            timer.start()
            try:
                _, status, usage = os.wait4(process.pid, 0)
            finally:
                timer.cancel()
                RUNNING.discard(process.pid)
            process.returncode = code = os.waitstatus_to_exitcode(status)
            cpu += usage.ru_utime + usage.ru_stime
            if expired.is_set():
                return "timeout", time.time() - start, cpu
        if code >= 0:
            break
    seconds = time.time() - start
    if code < 0:
        return "stopped", seconds, cpu
    if code == 0:
        return "pass", seconds, cpu
    with open(log_path) as log:
        output = log.read()
    failed = MAKE_ERROR.findall(output)
    target = command.split()[-1]
    if not failed or any(name != target for _, name in failed):
        return "no build", seconds, cpu
    return "fail", seconds, cpu


def expire(pid, expired):
    expired.set()
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def simulation_logs(dest):
    return [os.path.join(folder, name)
            for folder, _, names in os.walk(os.path.join(dest, "build"))
            for name in names if name.endswith(".log") and not name.startswith("build")]


def classify_failure(dest, log_path):
    """killed when a testbench check, assertion or watchdog fired, else error."""
    with open(log_path, errors="replace") as handle:
        make_output = handle.read()
    sim_output = ""
    for log in simulation_logs(dest):
        with open(log, errors="replace") as handle:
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
    parser.add_argument("--cases", default=os.path.join(ROOT, CASES),
                        help="rows that run only the cases reaching their line, with the make "
                        "variables that select them")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--optimized", action="store_true",
                        help="compile every model with the test's own C++ optimization")
    parser.add_argument("--optimized-units", default=os.path.join(ROOT, OPTIMIZED),
                        help="units whose models keep the test's own C++ optimization")
    parser.add_argument("--textual", action="store_true",
                        help="give every row its own copy with the new text, as before schemata")
    parser.add_argument("--unselected", action="store_true",
                        help="run each schema copy with no row selected first; it must pass")
    args = parser.parse_args()
    with open(args.optimized_units) as handle:
        optimized = {line.split("#")[0].strip() for line in handle} - {""}

    def flags(unit):
        return "" if args.optimized or unit in optimized else FAST_BUILD

    def test_flags(row):
        return " ".join(filter(None, [flags(row["unit"]), selected_cases.get(row["id"], "")]))

    rows = read_table(args.table)
    with open(args.waived) as handle:
        waived = {line.split("#")[0].strip() for line in handle} - {""}
    moved = read_moved(args.moved)
    unknown = sorted(set(moved) - {r["id"] for r in rows})
    if unknown:
        sys.exit(f"{args.moved}: no table row {', '.join(unknown)}")
    selected_cases = read_cases(args.cases)
    unknown = sorted(set(selected_cases) - {r["id"] for r in rows})
    if unknown:
        sys.exit(f"{args.cases}: no table row {', '.join(unknown)}")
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

    def finish(row, dest, at, log_path, result, spent, cpu):
        outcome = {"pass": "survived", "no build": "no build", "timeout": "timeout",
                   "stopped": "stopped"}.get(result)
        if result == "pass" and row["id"] in waived:
            outcome = "survived, waived"
        note = "" if at == int(row["line"]) else f"now line {at}"
        if result == "fail":
            outcome, check = classify_failure(dest, log_path)
            note = " ".join(filter(None, [note and note + ":", check]))
        return row, outcome, note, spent, cpu

    def told(done):
        row, outcome, _, spent, cpu = done
        build = "-O0" if flags(row["unit"]) else "own flags"
        copy = "textual" if row in textual else "schema"
        cases = f", {selected_cases[row['id']]}" if row["id"] in selected_cases else ""
        print(f"{row['id']} {row['unit']} ({build}, {copy}{cases}) {outcome} "
              f"({spent / 60:.1f} min, {cpu / 60:.1f} min CPU)", flush=True)
        return done

    def run_row(row):
        dest = os.path.join(args.out, row["id"])
        copy_tree(files, dest)
        at, _ = apply(row, dest, moved)
        log_path = os.path.join(args.out, f"{row['id']}.log")
        result, spent, cpu = run_test(row["test"], dest, args.timeout, log_path,
                                      test_flags(row))
        done = finish(row, dest, at, log_path, result, spent, cpu)
        if not args.keep:
            shutil.rmtree(dest)
        return told(done)

    # The rows of a unit run one after another in the unit's schema copy. Only the first run
    # builds the testbench, and every run starts from its own selection file and without the
    # simulation logs of the run before it, which classify_failure would read. When the copy
    # does not build, every row of the unit gets a textual copy, so that a row whose new text
    # does not build leaves the table as before.
    def run_schema(unit, placed):
        dest = os.path.join(args.out, unit)
        copy_tree(files, dest)
        selection = os.path.abspath(os.path.join(dest, "mutant.sel"))
        package = SELECTION_PACKAGE.replace("{path}", selection).split("\n")
        for name in {row["file"] for row, _, _ in placed}:
            lines = read_lines(os.path.join(dest, name))
            for row, at, text in placed:
                if row["file"] == name:
                    lines[at - 1] = indented(lines[at - 1], text)
            # the line directive keeps the file's own line numbers in messages
            write_lines(os.path.join(dest, name), package + [f'`line 1 "{name}" 0'] + lines)
        runs = [(None, 0)] if args.unselected else []
        runs += [(row, at) for row, at, _ in placed]
        results = []
        broken = ""
        for row, at in runs:
            if broken:
                results.append(told((row, "error", broken, 0.0, 0.0)))
                continue
            with open(selection, "w") as handle:
                handle.write(f"{int(row['id'][1:]) if row else 0}\n")
            for log in simulation_logs(dest):
                os.remove(log)
            log_path = os.path.join(args.out, f"{row['id'] if row else unit + '-unselected'}.log")
            result, spent, cpu = run_test(placed[0][0]["test"], dest, args.timeout, log_path,
                                          test_flags(row) if row else flags(unit))
            if result == "no build":
                print(f"unit {unit}: schema copy did not build ({spent / 60:.1f} min), its rows "
                      "get textual copies", flush=True)
                textual.extend(row for row, _, _ in placed)
                results = [run_row(row) for row, _, _ in placed]
                break
            if row is None:
                print(f"unit {unit}: schema with no row selected: {result} "
                      f"({spent / 60:.1f} min, {cpu / 60:.1f} min CPU)", flush=True)
                if result != "pass":
                    broken = f"schema with no row selected: {result}"
            else:
                results.append(told(finish(row, dest, at, log_path, result, spent, cpu)))
        if not args.keep:
            shutil.rmtree(dest)
        return results

    # Lines are found in the tree and rewritten before any copy is made. A row whose line has
    # no schema form, or whose line another row already holds, gets a textual copy of its own.
    results = []
    schemata = {}
    textual = []
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        at, why = locate(row, read_lines(path), moved) if os.path.exists(path) else (None, "")
        if not at:
            outcome = "line gone" if at is None else "ambiguous line"
            print(f"{row['id']} {row['unit']} {outcome}", flush=True)
            results.append((row, outcome, why, 0.0, 0.0))
        else:
            text = None if args.textual else schema(row["old"], row["new"], int(row["id"][1:]))
            taken = any(r["file"] == row["file"] and a == at
                        for r, a, _ in schemata.get(row["unit"], []))
            if text and not taken:
                schemata.setdefault(row["unit"], []).append((row, at, text))
            else:
                if not args.textual:
                    print(f"{row['id']} {row['unit']}: textual copy, "
                          f"{'line shared with another row' if taken else 'no schema form'}",
                          flush=True)
                textual.append(row)

    # The units of optimized.txt have the longest runs and start first, then the units with
    # most rows. No unmutated run here unless asked: the unit tests of the same CI run test
    # the tree.
    units_in_order = sorted(schemata, key=lambda u: (u not in optimized, -len(schemata[u])))
    own_copies = list(textual)
    with ThreadPoolExecutor(args.jobs) as pool:
        pending = [pool.submit(run_schema, unit, schemata[unit]) for unit in units_in_order]
        pending += [pool.submit(lambda row: [run_row(row)], row) for row in own_copies]
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                pending.remove(future)
                results += future.result()
    order = {row["id"]: number for number, row in enumerate(rows)}
    results.sort(key=lambda result: order[result[0]["id"]])

    print()
    print(f"{'id':6} {'unit':8} {'class':8} {'operator':22} {'copy':8} {'outcome':22} "
          f"{'min':>5} {'CPU':>5}  where")
    for row, outcome, note, spent, cpu in results:
        where = f"{row['file']}:{row['line']}" + (f" ({note[:70]})" if note else "")
        copy = "textual" if row in textual else "schema"
        print(f"{row['id']:6} {row['unit']:8} {row['class']:8} {row['operator']:22} {copy:8} "
              f"{outcome:22} {spent / 60:5.1f} {cpu / 60:5.1f}  {where}")
    print(f"run time {sum(r[3] for r in results) / 60:.1f} min and CPU time "
          f"{sum(r[4] for r in results) / 60:.1f} min summed over runs")
    for unit in sorted({row["unit"] for row in rows}):
        mine = [r for r in results if r[0]["unit"] == unit]
        print(f"unit {unit}: {len(mine)} rows, {sum(r[3] for r in mine) / 60:.1f} min and "
              f"{sum(r[4] for r in mine) / 60:.1f} min CPU summed, "
              f"longest {max(r[3] for r in mine) / 60:.1f} min")

    killed = sum(r[1] in ("killed", "survived, waived") for r in results)
    gone = sum(r[1] in ("no build", "line gone") for r in results)
    failed = len(results) - killed - gone
    if gone:
        print(f"{gone} rows did not build or lost their line; they leave the table")
    print(f"{killed} passed, {failed} failed")
    sys.exit(0 if killed == len(results) else 1)


if __name__ == "__main__":
    main()
