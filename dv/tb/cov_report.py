#!/usr/bin/env python3
"""Merges Verilator coverage data files and checks the RTL line and branch figures and the
test plan's cover bins against their limits and the exclusion list."""
import argparse
import collections
import os
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(code|branch|bin)\s+(\S+)\s*#\s*(\S.*)$")
CODE_SPAN = re.compile(r"^(.+):(\d+)(?:-(\d+))?$")
BRANCH_ARM = re.compile(r"^(.+):(\d+):(\w+)$")


def read_file_list(path, seen=None):
    """Every source named by a Verilator file list and the lists it includes."""
    seen = set() if seen is None else seen
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("-f"):
                nested = text[2:].strip()
                if nested not in seen:
                    seen.add(nested)
                    files += read_file_list(nested, seen)
            elif not text.startswith(("-", "+")):
                files.append(os.path.normpath(text))
    return files


def read_exclusions(path):
    code, arms, bins = [], [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.match(text)
            if not match:
                sys.exit(f"{path}:{number}: not 'code <file>:<lines> # reason', "
                         f"'branch <file>:<line>:<arm> # reason' or 'bin <name> # reason': "
                         f"{text}")
            kind, what, reason = match.groups()
            if kind == "code":
                span = CODE_SPAN.match(what)
                if not span:
                    sys.exit(f"{path}:{number}: unparsed line span: {what}")
                first = int(span.group(2))
                last = int(span.group(3) or first)
                code.append({"file": os.path.normpath(span.group(1)), "first": first,
                             "last": last, "reason": reason, "line": number, "used": False})
            elif kind == "branch":
                arm = BRANCH_ARM.match(what)
                if not arm:
                    sys.exit(f"{path}:{number}: unparsed branch arm: {what}")
                arms.append({"file": os.path.normpath(arm.group(1)), "at": int(arm.group(2)),
                             "arm": arm.group(3), "reason": reason, "line": number,
                             "used": False})
            else:
                bins.append({"pattern": what, "match": bin_pattern(what), "reason": reason,
                             "line": number, "used": False})
    return code, arms, bins


def bin_pattern(pattern):
    """A bin name pattern: * matches any text, everything else itself (bin names hold [ and ])"""
    return re.compile(".*".join(re.escape(part) for part in pattern.split("*")) + "$")


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "pkg"


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    start = prev = None
    for value in numbers:
        if prev is not None and value == prev + 1:
            prev = value
            continue
        if start is not None:
            out.append(f"{start}" if start == prev else f"{start}-{prev}")
        start = prev = value
    if start is not None:
        out.append(f"{start}" if start == prev else f"{start}-{prev}")
    return ",".join(out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage data files or folders of them")
    parser.add_argument("--rtl", default="rtl/ev_top.f", help="file list of the counted RTL")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/coverage_exclusions.txt"))
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    parser.add_argument("--missing", help="write the lines and branches not hit, by unit, here")
    parser.add_argument("--no-code", action="store_true",
                        help="cover bins only (data from a build without --coverage-line)")
    args = parser.parse_args()

    paths = []
    for item in args.data:
        if os.path.isdir(item):
            paths += sorted(os.path.join(item, name) for name in os.listdir(item)
                            if name.endswith(".dat"))
        else:
            paths.append(item)
    if not paths:
        sys.exit("FAIL coverage: no coverage data files")

    rtl = set(read_file_list(args.rtl))
    code_excl, arm_excl, bin_excl = read_exclusions(args.exclusions)
    failures = []

    # Merge the records: code points by source position over every instance and run, and
    # cover bins by name
    points = {}
    bins = collections.OrderedDict()
    for path in paths:
        with open(path, errors="replace") as data:
            for text in data:
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = RECORD.match(text)
                if not match:
                    sys.exit(f"FAIL coverage: {path}: unparsed line: {text[:80]}")
                fields = dict(FIELD.findall(match.group(1)))
                count = int(match.group(2))
                kind = fields.get("t")
                if kind == "covergroup":
                    name = fields.get("h")
                    if not name:
                        sys.exit(f"FAIL coverage: {path}: cover bin without a name")
                    bins[name] = bins.get(name, 0) + count
                    continue
                if kind not in ("line", "branch"):
                    continue
                source = os.path.normpath(os.path.relpath(fields.get("f", ""), ROOT)
                                          if os.path.isabs(fields.get("f", "")) else
                                          fields.get("f", ""))
                if source not in rtl:
                    continue
                key = (source, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
                entry = points.setdefault(key, {"count": 0, "lines": set()})
                entry["count"] += count
                entry["lines"] |= source_lines(fields.get("S", ""))

    # Code points on excluded lines leave both figures; an excluded point that was hit shows
    # that the exclusion is wrong
    def excluded(source, line):
        for rule in code_excl:
            if rule["file"] == source and rule["first"] <= line <= rule["last"]:
                rule["used"] = True
                return rule
        return None

    lines = {}
    branches = {}
    for (source, line, column, arm), entry in points.items():
        rule = excluded(source, line)
        if rule:
            if entry["count"]:
                failures.append(f"excluded code hit: {source}:{line} ({arm}), exclusion line "
                                f"{rule['line']}")
            continue
        for number in entry["lines"] or {line}:
            rule = excluded(source, number)
            if rule:
                if entry["count"]:
                    failures.append(f"excluded code hit: {source}:{number} (inside the point at "
                                    f"line {line}), exclusion line {rule['line']}")
                continue
            lines[(source, number)] = lines.get((source, number), False) or entry["count"] > 0
        if arm != "block":
            # One arm of a branch whose other arm is hit, so its line stays in the figures
            arm_rule = next((r for r in arm_excl if r["file"] == source and r["at"] == line
                             and r["arm"] == arm), None)
            if arm_rule:
                arm_rule["used"] = True
                if entry["count"]:
                    failures.append(f"excluded branch hit: {source}:{line} ({arm}), exclusion "
                                    f"line {arm_rule['line']}")
                continue
            branches[(source, line, column, arm)] = entry["count"] > 0

    if not args.no_code:
        if not points:
            failures.append("no line or branch points of the RTL in the data "
                            "(testbenches built without --coverage-line?)")
        # An RTL file with logic but no point in any run was compiled by no testbench
        seen = {source for source, *_ in points}
        for source in sorted(rtl - seen):
            with open(os.path.join(ROOT, source), errors="replace") as handle:
                if re.search(r"^\s*always", handle.read(), re.M):
                    failures.append(f"no line or branch point of {source} in any run")
        units = collections.OrderedDict()
        for (source, _), hit in sorted(lines.items()):
            units.setdefault(unit_of(source), [0, 0, 0, 0])
            units[unit_of(source)][0] += hit
            units[unit_of(source)][1] += 1
        for (source, *_), hit in sorted(branches.items()):
            units.setdefault(unit_of(source), [0, 0, 0, 0])
            units[unit_of(source)][2] += hit
            units[unit_of(source)][3] += 1
        print(f"RTL line and branch coverage of {len(paths)} runs")
        print(f"{'unit':8s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
        total = [0, 0, 0, 0]
        for unit, figures in sorted(units.items()):
            total = [a + b for a, b in zip(total, figures)]
            print(f"{unit:8s} {figures[0]:7d} / {figures[1]:5d} {percent(*figures[:2]):6.1f} "
                  f"{figures[2]:7d} / {figures[3]:5d} {percent(*figures[2:]):6.1f}")
        line_figure = percent(*total[:2])
        branch_figure = percent(*total[2:])
        print(f"{'all RTL':8s} {total[0]:7d} / {total[1]:5d} {line_figure:6.1f} "
              f"{total[2]:7d} / {total[3]:5d} {branch_figure:6.1f}")
        if line_figure < args.min_lines:
            failures.append(f"line coverage {line_figure:.1f}% is below {args.min_lines:.0f}%")
        if branch_figure < args.min_branches:
            failures.append(f"branch coverage {branch_figure:.1f}% is below "
                            f"{args.min_branches:.0f}%")

        if args.missing:
            with open(args.missing, "w") as out:
                for unit in sorted(units):
                    out.write(f"== {unit}\n")
                    files = sorted({s for s, _ in lines if unit_of(s) == unit} |
                                   {s for s, *_ in branches if unit_of(s) == unit})
                    for source in files:
                        missed = [n for (s, n), hit in lines.items() if s == source and not hit]
                        arms = sorted((line, arm) for (s, line, _, arm), hit in branches.items()
                                      if s == source and not hit)
                        if not missed and not arms:
                            continue
                        out.write(f"{source}: {len(missed)} lines, {len(arms)} branches\n")
                        if missed:
                            out.write(f"  lines {ranges(missed)}\n")
                        if arms:
                            out.write("  branches " +
                                      " ".join(f"{line}:{arm}" for line, arm in arms) + "\n")
            print(f"lines and branches not hit: {args.missing}")

    # Cover bins: every bin must be hit or listed as unreachable with its reason
    if not bins:
        failures.append("no cover bins in the data")
    per_point = collections.OrderedDict()
    for name, count in bins.items():
        point, _, bin_name = name.rpartition(".")
        per_point.setdefault(point, []).append((bin_name, count))
    print(f"\ncover bins of {len(paths)} runs (hit / bins, unreachable bins listed apart)")
    unhit = []
    for point, entries in per_point.items():
        hit = 0
        listed = []
        for bin_name, count in entries:
            name = f"{point}.{bin_name}"
            rule = next((r for r in bin_excl if r["match"].match(name)), None)
            if rule:
                rule["used"] = True
                listed.append(bin_name)
                if count:
                    failures.append(f"bin listed as unreachable was hit: {name} (exclusion "
                                    f"line {rule['line']})")
            elif count:
                hit += 1
            else:
                unhit.append(name)
        print(f"{point:40s} {hit:4d} / {len(entries) - len(listed):4d}"
              + (f"   ({len(listed)} unreachable)" if listed else ""))
    for name in unhit:
        print(f"    not hit: {name}")
    if unhit:
        failures.append(f"{len(unhit)} cover bins not hit and not listed as unreachable")

    for rule in code_excl + arm_excl:
        if not rule["used"] and not args.no_code:
            failures.append(f"exclusion line {rule['line']} matches no code point")
    for rule in bin_excl:
        if not rule["used"]:
            failures.append(f"exclusion line {rule['line']} matches no cover bin")

    for text in failures:
        print(f"FAIL coverage: {text}")
    if failures:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
