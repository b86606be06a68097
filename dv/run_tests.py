#!/usr/bin/env python3
"""Runs the tests named in list files and prints one summary line.

A list line is `name [Nc] [Mg] | command`. Nc is the number of cores the command keeps busy
(1 if not given, never more than --jobs) and Mg the memory in GB that it may reach (1 if not
given). A line starts only when both fit in what the running lines leave of --jobs and
--mem, and the command sees its cores as $SLOT_CORES. A line `---` waits for everything above
it. Names starting with `build:` are build steps: they must succeed but are not counted as
tests. A `+` between list files starts a new chain: its lines wait only for the lines above
them in their own chain. The chains share the cores, and their first lines are queued in
turn so that every chain starts at once. The lists after a `=` wait for every chain and run
last.

Every line prints its wall time and its CPU time (user plus system time of its whole process
tree, which the shell collects from its children), and the summary prints both for the run.

A line holds its declared cores for its whole run, even while it uses fewer (a serial pass, the
tail of a parallel step), so a line may also start on cores that /proc/stat shows idle over the
last ten seconds, within the memory rules and up to twice --jobs in declared cores. A line that
has waited five minutes stops this for the lines queued behind it, so a wide line gets its cores
once the running lines end.
"""
import argparse
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

# a line that waited this long holds back lines queued behind it until it fits
RESERVE_AFTER = 30.0
# and after this long, it also stops the lines behind it from starting on idle cores
HOLD_AFTER = 300.0
# memory the machine keeps for everything that is not a line
MEM_RESERVE_GB = 3.0
# idle cores are measured over this many seconds, and only while no line started in them
IDLE_WINDOW = 10.0
# lines started on idle cores may bring the declared cores up to this many times the jobs
BORROW_LIMIT = 2
# what a compiler or simulator prints when the kernel ended it for memory
KILLED = re.compile(r"signal 9\b|Killed signal terminated|internal compiler error: Killed|^Killed$",
                    re.MULTILINE)


class Line:
    def __init__(self, path, text):
        head, _, command = text.partition("|")
        fields = head.split()
        if not command.strip() or not fields:
            sys.exit(f"unparsed line in {path}: {text}")
        self.name, self.command = fields[0], command.strip()
        self.cores, self.mem = 1, 1.0
        for field in fields[1:]:
            if re.fullmatch(r"\d+c", field):
                self.cores = int(field[:-1])
            elif re.fullmatch(r"\d+(\.\d+)?g", field):
                self.mem = float(field[:-1])
            else:
                sys.exit(f"unparsed line in {path}: {text}")
        self.chain = 0
        self.queued = 0.0
        self.tries = 0


def read_lists(paths):
    stages = [[]]
    for path in paths:
        for text in pathlib.Path(path).read_text().splitlines():
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text == "---":
                stages.append([])
                continue
            stages[-1].append(Line(path, text))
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
        for text in pathlib.Path(path).read_text().splitlines():
            text = text.strip()
            if text and not text.startswith("#"):
                known.add(text.split()[0])
    return known


def mem_total_gb():
    for text in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if text.startswith("MemTotal:"):
            return int(text.split()[1]) / 2**20
    return 8.0


def mem_available_gb():
    for text in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if text.startswith("MemAvailable:"):
            return int(text.split()[1]) / 2**20
    return 0.0


class IdleCores:
    """Cores of this process's CPU set that stood idle over the last IDLE_WINDOW seconds."""

    def __init__(self):
        self.cpus = {f"cpu{cpu}" for cpu in os.sched_getaffinity(0)}
        self.samples = []

    def read(self):
        idle = total = 0
        try:
            text = pathlib.Path("/proc/stat").read_text()
        except OSError:
            return None
        for row in text.splitlines():
            fields = row.split()
            if fields and fields[0] in self.cpus:
                ticks = [int(value) for value in fields[1:9]]
                idle += ticks[3] + ticks[4]
                total += sum(ticks)
        return (idle, total) if total else None

    def sample(self, now):
        ticks = self.read()
        if ticks is None:
            self.samples = []
            return
        self.samples.append((now, ticks))
        while len(self.samples) > 2 and now - self.samples[1][0] >= IDLE_WINDOW:
            self.samples.pop(0)

    def idle(self, since):
        """Idle cores over the window, or 0 when a line started inside it."""
        if len(self.samples) < 2:
            return 0.0
        (first, (idle0, total0)), (last, (idle1, total1)) = self.samples[0], self.samples[-1]
        if last - first < IDLE_WINDOW or first < since or total1 <= total0:
            return 0.0
        return len(self.cpus) * (idle1 - idle0) / (total1 - total0)


class Running:
    def __init__(self, line, cores, logdir):
        self.line, self.cores = line, cores
        self.start = time.time()
        self.log = logdir / f"{line.name.replace(':', '_')}.log"
        env = dict(os.environ, SLOT_CORES=str(cores))
        with self.log.open("w") as out:
            self.process = subprocess.Popen(line.command, shell=True, stdout=out,
                                            stderr=subprocess.STDOUT, env=env,
                                            start_new_session=True)

    def poll(self):
        """None while running, else (exit status, peak memory of its largest process in GB,
        CPU seconds of its process tree)."""
        pid, status, usage = os.wait4(self.process.pid, os.WNOHANG)
        if pid == 0:
            return None
        self.process.returncode = os.waitstatus_to_exitcode(status)
        return self.process.returncode, usage.ru_maxrss / 2**20, usage.ru_utime + usage.ru_stime

    def stop(self):
        try:
            os.killpg(self.process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--logdir", default="build/logs")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--mem", type=float, default=0.0,
                        help="GB that the lines may use together (default: memory less 3 GB)")
    args = parser.parse_args()
    jobs = max(1, args.jobs)
    mem_budget = args.mem or max(2.0, mem_total_gb() - MEM_RESERVE_GB)

    logdir = pathlib.Path(args.logdir)
    logdir.mkdir(parents=True, exist_ok=True)
    known = read_known(args.known)
    passed, failed, known_failed, fixed, rerun = [], [], [], [], []
    logs = {}

    begin = time.time()
    cpu_total = 0.0
    idle_cores = IdleCores()
    last_start = begin
    chains, last = read_chains(args.lists)
    # the lists after = are one more chain, started when every other chain has ended
    joined = len(chains)
    chains.append(last)
    names = [line.name for chain in chains for stage in chain for line in stage]
    if len(set(names)) != len(names):
        sys.exit("a name appears twice in the lists")
    position = [0] * len(chains)
    waiting = [0] * len(chains)
    broken = [False] * len(chains)
    queue, running = [], []

    def next_stage(number):
        # the chain's next stage, after failing at once every stage behind a failed build step
        while position[number] < len(chains[number]):
            stage = chains[number][position[number]]
            position[number] += 1
            if not broken[number]:
                waiting[number] = len(stage)
                for line in stage:
                    line.chain = number
                return stage
            for line in stage:
                failed.append(line.name)
                print(f"{line.name:40s} {'FAIL (build step failed)':30s}", flush=True)
        return []

    def enqueue(lines):
        now = time.time()
        for line in lines:
            line.queued = now
        queue.extend(lines)

    def start_lines():
        nonlocal last_start
        declared = sum(run.cores for run in running)
        free_cores = jobs - declared
        free_mem = mem_budget - sum(run.line.mem for run in running)
        live_mem = mem_available_gb() - MEM_RESERVE_GB
        now = time.time()
        idle = idle_cores.idle(last_start)
        held = False
        for line in list(queue):
            cores = min(line.cores, jobs)
            fits_mem = line.mem <= free_mem and line.mem <= live_mem
            fits = cores <= free_cores and fits_mem
            # declared cores taken, but enough of them measured idle
            borrow = (not fits and not held and fits_mem and cores <= idle
                      and declared + cores <= BORROW_LIMIT * jobs)
            if fits or borrow or not running:
                queue.remove(line)
                running.append(Running(line, cores, logdir))
                free_cores -= cores
                free_mem -= line.mem
                live_mem -= line.mem
                declared += cores
                last_start = now
                if borrow:
                    print(f"{line.name:40s} started on idle cores ({idle:.1f} idle)", flush=True)
                idle -= cores
            elif now - line.queued > RESERVE_AFTER:
                free_cores -= cores
                free_mem -= line.mem
                live_mem -= line.mem
                held = held or now - line.queued > HOLD_AFTER

    # the first stages are queued in turn, one line of each chain at a time
    first = [next_stage(number) for number in range(joined)]
    enqueue([stage[row] for row in range(max((len(stage) for stage in first), default=0))
             for stage in first if row < len(stage)])
    if not queue:
        enqueue(next_stage(joined))

    try:
        while queue or running:
            idle_cores.sample(time.time())
            start_lines()
            time.sleep(0.5)
            for run in list(running):
                result = run.poll()
                if result is None:
                    continue
                running.remove(run)
                line, (code, peak, cpu) = run.line, result
                seconds = time.time() - run.start
                cpu_total += cpu
                text = run.log.read_text(errors="replace")
                logs[line.name] = run.log
                # a line that the kernel ended for memory runs once more, alone if need be
                if code != 0 and line.tries == 0 and (code in (-9, 137) or KILLED.search(text)):
                    line.tries += 1
                    rerun.append(line.name)
                    print(f"{line.name:40s} {'killed from outside, rerun':30s} {seconds:7.1f} s "
                          f"{cpu:8.1f} s CPU", flush=True)
                    line.queued = time.time() - RESERVE_AFTER
                    queue.insert(0, line)
                    continue
                # a test passes only when it exits 0 and says so itself
                ok = code == 0
                if not line.name.startswith("build:"):
                    ok = ok and re.search(r"\bpass", text, re.IGNORECASE) is not None
                if line.name.startswith("build:"):
                    state = "done" if ok else "FAIL"
                    if not ok:
                        broken[line.chain] = True
                        failed.append(line.name)
                elif ok and line.name in known:
                    fixed.append(line.name)
                    state = "pass (listed as known failure)"
                elif ok:
                    passed.append(line.name)
                    state = "pass"
                elif line.name in known:
                    known_failed.append(line.name)
                    state = "known failure"
                else:
                    failed.append(line.name)
                    state = "FAIL"
                print(f"{line.name:40s} {state:30s} {seconds:7.1f} s {cpu:8.1f} s CPU  "
                      f"{run.cores}c {peak:5.1f} GB  {run.log}", flush=True)
                waiting[line.chain] -= 1
                if waiting[line.chain] == 0:
                    print(f"chain {line.chain + 1} stage {position[line.chain]} done at "
                          f"{time.time() - begin:.0f} s", flush=True)
                    enqueue(next_stage(line.chain))
                if not running and not queue and position[joined] == 0:
                    enqueue(next_stage(joined))
    finally:
        for run in running:
            run.stop()

    for name in failed:
        if name in logs:
            print(f"--- tail of {name}")
            print("\n".join(logs[name].read_text(errors="replace").splitlines()[-15:]))
    if rerun:
        print(f"rerun after a kill from outside: {' '.join(rerun)}")
    print(f"known failures: {len(known_failed)} ({' '.join(sorted(known_failed))})")
    if fixed:
        print(f"listed as known but passing: {' '.join(sorted(fixed))}")
    print(f"run: {time.time() - begin:.0f} s wall, {cpu_total:.0f} s CPU on {jobs} jobs")
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
