#!/usr/bin/env python3
"""Proves a surviving mutant equivalent to the design. The row's change goes on a copy of its
file, whose module is renamed <module>_mutant, and a miter compares the outputs of both from
reset. dv/mutants/equiv/<module>.sby runs it to a bounded depth from any power-up state, and
<module>.ys writes it for ABC's dprove, which proves it without a bound, for each STORE value."""

import argparse
import os
import re
import shutil
import subprocess
import sys

import run


def prepare(row, work):
    """The mutated copy as <work>/mutant.sv. Returns the module name."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(os.path.join(work, os.path.dirname(row["file"])))
    shutil.copy2(os.path.join(run.ROOT, row["file"]), os.path.join(work, row["file"]))
    at, why = run.apply(row, work, run.read_moved(os.path.join(run.ROOT, run.MOVED)))
    if at is None:
        sys.exit(f"{row['id']}: line gone")
    if at == 0:
        sys.exit(f"{row['id']}: ambiguous line, {why}")
    with open(os.path.join(work, row["file"])) as handle:
        text = handle.read()
    text, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M)
    if count != 1:
        sys.exit(f"{row['file']}: module {module} not found once")
    with open(os.path.join(work, "mutant.sv"), "w") as handle:
        handle.write(text)
    print(f"{row['id']}: {row['file']}:{at}: {row['old']} -> {row['new']}", flush=True)
    return module


def template(module, suffix, work, **values):
    with open(os.path.join(run.ROOT, "dv", "mutants", "equiv", module + suffix)) as handle:
        text = handle.read()
    values = {"ROOT": run.ROOT, "MUTANT": os.path.join(work, "mutant.sv"), **values}
    for name, value in values.items():
        text = text.replace(f"@{name}@", str(value))
    return text


def bounded(module, work):
    """SymbiYosys BMC of the miter, every register starting free in each copy."""
    with open(os.path.join(work, f"{module}.sby"), "w") as handle:
        handle.write(template(module, ".sby", work))
    result = subprocess.run(["sby", "-f", f"{module}.sby"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    for line in result.stdout.splitlines():
        if "DONE" in line:
            print(line, flush=True)
    print(f"bounded, any power-up state: {'PASS' if result.returncode == 0 else 'FAIL'}",
          flush=True)
    return 1 if result.returncode else 0


def unbounded(module, work):
    """dprove of the miter, the registers without a reset starting at zero in both copies."""
    status = 0
    for store in (0, 1):
        script = os.path.join(work, f"miter_store{store}.ys")
        aiger = os.path.join(work, f"miter_store{store}.aig")
        with open(script, "w") as handle:
            handle.write(template(module, ".ys", work, STORE=store, AIGER=aiger))
        written = subprocess.run(["yosys", "-q", "-l", f"miter_store{store}.log", script],
                                 cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        proof = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}; fold; strash; dprove"],
                               cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True)
        with open(os.path.join(work, f"dprove_store{store}.log"), "w") as handle:
            handle.write(proof.stdout)
        proved = written.returncode == 0 and "Networks are equivalent" in proof.stdout
        print(f"unbounded, STORE={store}: {'PASS' if proved else 'FAIL'} "
              f"(dprove_store{store}.log)", flush=True)
        status |= 0 if proved else 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id of mutants.tsv")
    parser.add_argument("--out", default=os.path.join(run.ROOT, "build", "mutants", "equiv"))
    parser.add_argument("--unbounded-only", action="store_true",
                        help="skip the bounded run, which takes about 25 minutes")
    args = parser.parse_args()

    rows = [r for r in run.read_table(os.path.join(run.ROOT, run.TABLE)) if r["id"] == args.row]
    if not rows:
        sys.exit(f"no row {args.row}")
    work = os.path.abspath(os.path.join(args.out, rows[0]["id"]))
    module = prepare(rows[0], work)
    status = 0
    if args.unbounded_only:
        print("bounded: skipped", flush=True)
    else:
        status |= bounded(module, work)
    status |= unbounded(module, work)
    print(f"{rows[0]['id']}: {'equivalent' if status == 0 else 'not proved'}")
    return 1 if status else 0


if __name__ == "__main__":
    sys.exit(main())
