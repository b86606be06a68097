#!/usr/bin/env python3
"""Runs the tests named in list files and prints one summary line.

A list line is `name | command`. A line `---` waits for everything above it.
Names starting with `build:` are build steps: they must succeed but are not
counted as tests. A `+` between list files starts a new chain: its lines wait
only for the lines above them in their own chain. The chains share the jobs,
and their first lines are queued in turn so that every chain starts at once.
The lists after a `=` wait for every chain and run last.
"""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time


def read_lists(paths):
    stages = [[]]
    for path in paths:
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line == "---":
                stages.append([])
                continue
            name, _, command = line.partition("|")
            if not command.strip():
                sys.exit(f"unparsed line in {path}: {line}")
            stages[-1].append((name.strip(), command.strip()))
    return [stage for stage in stages if stage]


def read_chains(paths):
    """The chains of the lists before a `=`, and the stages of the lists after it."""
    last = paths.index("=") if "=" in paths else len(paths)
    after = paths[last + 1:]
    if "=" in after or "+" in after:
        sys.exit("the lists after = form one chain")
    chains = [[]]
    for path in paths[:last]:
        if path == "+":
            chains.append([])
        else:
            chains[-1].append(path)
    return [read_lists(chain) for chain in chains if chain], read_lists(after)


def read_known(path):
    known = set()
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def run_one(name, command, logdir):
    start = time.time()
    log = logdir / f"{name.replace(':', '_')}.log"
    with log.open("w") as out:
        result = subprocess.run(command, shell=True, stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    # a test passes only when it exits 0 and says so itself
    ok = result.returncode == 0
    if not name.startswith("build:"):
        ok = ok and re.search(r"\bpass", text, re.IGNORECASE) is not None
    return name, ok, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--logdir", default="build/logs")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    logdir = pathlib.Path(args.logdir)
    logdir.mkdir(parents=True, exist_ok=True)
    known = read_known(args.known)
    passed, failed, known_failed, fixed = [], [], [], []
    logs = {}

    begin = time.time()
    chains, last = read_chains(args.lists)
    # the lists after = are one more chain, started when every other chain has ended
    joined = len(chains)
    chains.append(last)
    names = [name for chain in chains for stage in chain for name, _ in stage]
    if len(set(names)) != len(names):
        sys.exit("a name appears twice in the lists")
    position = [0] * len(chains)
    waiting = [0] * len(chains)
    broken = [False] * len(chains)
    running = {}

    def next_stage(number):
        # the chain's next stage, after failing at once every stage behind a failed build step
        while position[number] < len(chains[number]):
            stage = chains[number][position[number]]
            position[number] += 1
            if not broken[number]:
                waiting[number] = len(stage)
                return stage
            for name, _ in stage:
                failed.append(name)
                print(f"{name:40s} {'FAIL (build step failed)':30s}", flush=True)
        return []

    def submit(pool, number, name, command):
        running[pool.submit(run_one, name, command, logdir)] = number

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # the first stages are queued in turn, one line of each chain at a time, so that every
        # chain starts at once
        first = [next_stage(number) for number in range(joined)]
        for row in range(max((len(stage) for stage in first), default=0)):
            for number, stage in enumerate(first):
                if row < len(stage):
                    submit(pool, number, *stage[row])
        if not running:
            for name, command in next_stage(joined):
                submit(pool, joined, name, command)
        while running:
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                number = running.pop(future)
                name, ok, seconds, log = future.result()
                logs[name] = log
                if name.startswith("build:"):
                    state = "done" if ok else "FAIL"
                    if not ok:
                        broken[number] = True
                        failed.append(name)
                elif ok and name in known:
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
                waiting[number] -= 1
                if waiting[number] == 0:
                    print(f"chain {number + 1} stage {position[number]} done at "
                          f"{time.time() - begin:.0f} s", flush=True)
                    for name, command in next_stage(number):
                        submit(pool, number, name, command)
                if not running and position[joined] == 0:
                    for name, command in next_stage(joined):
                        submit(pool, joined, name, command)

    for name in failed:
        if name in logs:
            print(f"--- tail of {name}")
            print("\n".join(logs[name].read_text(errors="replace").splitlines()[-15:]))
    print(f"known failures: {len(known_failed)} ({' '.join(sorted(known_failed))})")
    if fixed:
        print(f"listed as known but passing: {' '.join(sorted(fixed))}")
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
