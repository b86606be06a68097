#!/usr/bin/env python3
"""Runs the tests named in a list file and prints one summary line."""
import argparse
import pathlib
import re
import subprocess
import sys
import time


def read_list(path):
    entries = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, command = line.partition("|")
        if not command.strip():
            sys.exit(f"unparsed line in {path}: {line}")
        entries.append((name.strip(), command.strip()))
    return entries


def read_known(path):
    known = set()
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--logdir", default="build/logs")
    args = parser.parse_args()

    logdir = pathlib.Path(args.logdir)
    logdir.mkdir(parents=True, exist_ok=True)
    known = read_known(args.known)
    passed, failed, known_failed, fixed = [], [], [], []

    entries = [entry for path in args.lists for entry in read_list(path)]
    for name, command in entries:
        start = time.time()
        log = logdir / f"{name}.log"
        with log.open("w") as out:
            result = subprocess.run(command, shell=True, stdout=out, stderr=subprocess.STDOUT)
        text = log.read_text(errors="replace")
        # a test passes only when it exits 0 and says so itself
        ok = result.returncode == 0 and re.search(r"\bpass", text, re.IGNORECASE) is not None
        seconds = time.time() - start
        if ok and name in known:
            fixed.append(name)
            state = "pass (listed as known failure)"
        elif ok:
            passed.append(name)
            state = "pass"
        elif name in known:
            known_failed.append(name)
            state = "known failure"
        else:
            failed.append(name)
            state = "FAIL"
        print(f"{name:40s} {state:30s} {seconds:7.1f} s  {log}", flush=True)

    for name in failed:
        print(f"--- tail of {name}")
        print("\n".join((logdir / f"{name}.log").read_text(errors="replace").splitlines()[-15:]))
    print(f"known failures: {len(known_failed)} ({' '.join(known_failed)})")
    if fixed:
        print(f"listed as known but passing: {' '.join(fixed)}")
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
