#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL with shuf and append them to mutants.tsv."""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
HEADER = [
    "# Deliberate test bugs (mutants) for the unit testbenches. Each row is applied to a",
    "# copy of the tree by dv/mutants/run.py and never to the design itself. Rows are",
    "# appended by dv/mutants/draw.py and never rewritten.",
]

# unit: RTL file list, test command
UNITS = {
    "seq": ("rtl/seq/ev_seq.f", "make -f dv/unit/seq/seq.mk test-seq"),
    "lsu_chk": ("rtl/lsu/ev_lsu_chk.f", "make -f dv/unit/lsu_chk/lsu_chk.mk test-lsu-chk"),
    "sb": ("rtl/sb/ev_sb.f", "make -f dv/unit/sb/sb.mk test-sb"),
    "cmt": ("rtl/cmt/ev_cmt.f", "make -f dv/unit/cmt/cmt.mk test-cmt"),
    "fma": ("rtl/fma/ev_fma.f", "make -f dv/unit/fma/fma.mk test-fma"),
    "lane": ("rtl/lane/ev_lane.f", "make -f dv/unit/lane/lane.mk test-lane"),
    "lsu": ("rtl/lsu/ev_lsu_pipe.f", "make -f dv/unit/lsu/lsu.mk test-lsu"),
    "ialu": ("rtl/ialu/ev_ialu.f", "make -f dv/unit/ialu/ialu.mk test-ialu"),
    "cvt": ("rtl/cvt/ev_cvt.f", "make -f dv/unit/cvt/cvt.mk test-cvt"),
    "fdiv": ("rtl/fdiv/ev_fdiv.f", "make -f dv/unit/fdiv/fdiv.mk test-fdiv"),
    "perm": ("rtl/perm/ev_perm.f", "make -f dv/unit/perm/perm.mk test-perm"),
    "red": ("rtl/red/ev_red.f", "make -f dv/unit/red/red.mk test-red"),
}

# A line is control when one of its signal names (any name with a lower-case letter)
# contains one of these stems, or has en or we as a whole underscore-separated part.
CONTROL_STEMS = re.compile(
    r"valid|ready|state|count|cnt|ptr|full|empty|stall|grant|busy|last|done|flush|enable"
    r"|fire|pend|wait", re.I)
CONTROL_PARTS = {"en", "we"}

DECL_START = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|localparam|parameter|typedef|"
    r"input|output|inout|genvar|import|module|endmodule|function|endfunction|task|endtask|"
    r"struct|enum|union|interface|modport|package|endpackage|generate|endgenerate|"
    r"always_ff|always_comb|always_latch|always|initial|automatic|default\s*:\s*begin)\b")
USER_DECL = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,]$")
BLOCK_ONLY = re.compile(r"^(end|begin|endcase|else|join|fork)\b[\s\w:]*$")
IDENT = re.compile(r"[A-Za-z_][\w$]*")


# Source scanning

def strip_comments(lines):
    """Return each line with comments blanked out."""
    out = []
    in_block = False
    for text in lines:
        code = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            else:
                code += text[i]
                i += 1
        out.append(code.rstrip())
    return out


def mask_brackets(code):
    """Blank out index and part-select brackets so operators inside them are never mutated."""
    out = list(code)
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        if depth:
            out[i] = "\0"
        if ch == "]" and depth:
            depth -= 1
    return "".join(out)


def assign_split(code):
    """Position just after the first assignment operator (= or <=) at paren depth 0, or -1."""
    depth = 0
    i = 0
    while i < len(code):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "<" and code.startswith("<=", i):
            return i + 2
        elif depth == 0 and ch == "=" and not code.startswith("==", i) and (
                i == 0 or code[i - 1] not in "=!<>"):
            return i + 1
        i += 1
    return -1


def paren_end(code, start):
    """Index of the parenthesis closing the one at start, or -1."""
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def regions(code, continuation):
    """Expression regions of a statement line as (start, end, kind) with kind cond or expr."""
    if continuation:
        body = code.rstrip(";")
        first = len(body) - len(body.lstrip())
        return [(first, len(body), "expr")]
    found = []
    pos = 0
    match = re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", code)
    if match:
        open_at = code.index("(", match.start())
        close = paren_end(code, open_at)
        if close < 0:
            return [(open_at + 1, len(code), "cond")]
        found.append((open_at + 1, close, "cond"))
        pos = close + 1
    else:
        match = re.match(r"^\s*(else\b)?\s*", code)
        pos = match.end()
        item = re.match(r"^\s*[\w'.:]+(\s*,\s*[\w'.:]+)*\s*:(?!:)\s*", code[pos:])
        if item and not code[pos:].lstrip().startswith(("assign", "return")):
            pos += item.end()
    rest = code[pos:]
    stripped = rest.strip()
    if stripped.startswith("return "):
        start = pos + rest.index("return") + len("return")
        found.append((start, len(code.rstrip(";")), "expr"))
        return found
    if stripped.startswith("assign "):
        pos += rest.index("assign") + len("assign")
        rest = code[pos:]
    if not stripped or stripped in ("begin", ";") or re.match(r"^begin\b", stripped):
        return found
    split = assign_split(rest)
    if split < 0:
        return found
    end = len(code.rstrip().rstrip(";"))
    found.append((pos + split, end, "expr"))
    return found


def statement_lines(path):
    """Yield (line number, text, code, region list) for every statement line of a file."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    codes = strip_comments(lines)
    in_header = False
    continuation = False
    for number, (text, code) in enumerate(zip(lines, codes), start=1):
        stripped = code.strip()
        if not stripped:
            continue
        if re.match(r"^module\b", stripped) and not re.match(r"^module\s+\w+\s*;$", stripped):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;$", stripped):
                in_header = False
            continue
        was_continuation = continuation
        continuation = False
        if not was_continuation:
            if DECL_START.match(stripped) or USER_DECL.match(stripped) or BLOCK_ONLY.match(stripped):
                continue
            if stripped.startswith(".") or re.match(r"^(for|while|case|unique|priority)\b", stripped):
                continue
            if re.search(r"\bbegin\s*:", stripped) or re.search(r"\)\s*;$", stripped) and \
                    re.match(r"^\w+\s+\w+\s*\(", stripped):
                continue
            if re.match(r"^\w+(\s*#\s*\(.*\))?\s+\w+\s*\($", stripped):
                continue
        found = regions(code, was_continuation)
        if not found:
            continue
        if not stripped.endswith((";", "begin")) and not re.search(r"\bbegin\b", stripped):
            continuation = True
        yield number, text, code, found


def is_control(code):
    for name in IDENT.findall(code):
        if not re.search(r"[a-z]", name):
            continue
        if CONTROL_STEMS.search(name) or CONTROL_PARTS & set(name.lower().split("_")):
            return True
    return False


# Mutation operators, in their fixed order. Each returns the mutated code or None.

def _first(code, spans, pattern, skip=None):
    masked = mask_brackets(code)
    for start, end, kind in spans:
        for match in re.finditer(pattern, masked[start:end]):
            if skip and skip(masked, start + match.start(), start + match.end(), kind):
                continue
            return start + match.start(), start + match.end(), kind
    return None


def _splice(code, at, new):
    return code[:at[0]] + new + code[at[1]:]


def op_invert_condition(code, spans):
    for start, end, kind in spans:
        if kind == "cond" and end < len(code) and code[end] == ")":
            return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    for start, end, kind in spans:
        match = re.match(r"(\s*)([\w.]+(\[[^\]]*\])*|\([^()]*\))\s*\?", code[start:end])
        if match:
            at = start + len(match.group(1))
            return code[:at] + "!" + code[at:]
    return None


def op_swap_equality(code, spans):
    at = _first(code, spans, r"(?<![=!<>])(==|!=)(?!=)")
    if at:
        return _splice(code, at, "!=" if code[at[0]:at[1]] == "==" else "==")
    return None


def op_swap_bitwise(code, spans):
    at = _first(code, spans, r"(?<![&|])[&|](?![&|=>-])")
    if at:
        return _splice(code, at, "|" if code[at[0]] == "&" else "&")
    return None


def op_swap_logical(code, spans):
    at = _first(code, spans, r"&&|\|\|")
    if at:
        return _splice(code, at, "||" if code[at[0]] == "&" else "&&")
    return None


def op_swap_add_sub(code, spans):
    def unary(masked, begin, end, kind):
        before = masked[:begin].rstrip()
        return not before or before[-1] in "([{,?:=<>!&|^~+-*" or before.endswith("return")
    at = _first(code, spans, r"(?<![+\-])[+\-](?![+\-:=>])", skip=unary)
    if at:
        return _splice(code, at, "-" if code[at[0]] == "+" else "+")
    return None


def op_constant_off_by_one(code, spans):
    pattern = r"(?<![\w'$])(\d+)?'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])"
    at = _first(code, spans, pattern)
    if not at:
        return None
    match = re.fullmatch(pattern, code[at[0]:at[1]])
    if match.group(5) is not None:
        return _splice(code, at, str(int(match.group(5)) + 1))
    width = int(match.group(1)) if match.group(1) else 32
    base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
    value = int(match.group(4).replace("_", ""), base)
    value = value + 1 if value + 1 < (1 << width) else value - 1
    digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
    return _splice(code, at, f"{match.group(1) or ''}'{match.group(2)}{match.group(3)}{digits}")


def op_swap_compare(code, spans):
    at = _first(code, spans, r"(?<![<>=!|-])(<=|>=|<|>)(?![<>=])")
    if at:
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return _splice(code, at, swap[code[at[0]:at[1]]])
    return None


def _signal_term(code, spans):
    """First signal name (not a constant, call, cast or concatenation member) in the spans."""
    masked = mask_brackets(code)
    for start, end, kind in spans:
        for match in re.finditer(r"(?<![\w'$.])[A-Za-z_]\w*(\.\w+)*(\0+(\.\w+)*)*", masked[start:end]):
            name = match.group(0).split(".")[0].rstrip("\0")
            begin = start + match.start()
            finish = start + match.end()
            after = masked[finish:].lstrip()
            if not re.search(r"[a-z]", name) or name in ("begin", "end", "else"):
                continue
            if after.startswith(("(", "'", "::")) or masked[:begin].rstrip().endswith("::"):
                continue
            if masked[:begin].count("{") > masked[:begin].count("}"):
                continue
            return begin, finish
    return None


def op_force_zero(code, spans):
    at = _signal_term(code, spans)
    return _splice(code, at, "'0") if at else None


def op_force_one(code, spans):
    at = _signal_term(code, spans)
    return _splice(code, at, "'1") if at else None


def op_drop_inversion(code, spans):
    at = _first(code, spans, r"!(?!=)|~(?![&|^])")
    return _splice(code, at, "") if at else None


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_equality", op_swap_equality),
    ("swap_bitwise_and_or", op_swap_bitwise),
    ("swap_logical_and_or", op_swap_logical),
    ("swap_add_sub", op_swap_add_sub),
    ("constant_off_by_one", op_constant_off_by_one),
    ("swap_less_less_equal", op_swap_compare),
    ("force_zero", op_force_zero),
    ("force_one", op_force_one),
    ("drop_inversion", op_drop_inversion),
]


def mutate(seed, path, number, code, spans):
    """Seeded start in the operator list, then the first operator that applies."""
    start = random.Random(f"{seed}:{path}:{number}").randrange(len(OPERATORS))
    for name, operator in OPERATORS[start:] + OPERATORS[:start]:
        new = operator(code, spans)
        if new is not None and new != code:
            return name, new
    return None


def unit_files(unit):
    flist = os.path.join(ROOT, UNITS[unit][0])
    if not os.path.exists(flist):
        return []
    files = []
    with open(flist) as handle:
        for entry in handle.read().split():
            if entry.endswith(".sv") and not entry.endswith("_pkg.sv") and \
                    os.path.exists(os.path.join(ROOT, entry)):
                files.append(entry)
    return files


def eligible(unit, seed):
    """Every mutable statement line of a unit as a dict, with its class and mutation."""
    result = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as handle:
            raw = handle.read().split("\n")
        for number, text, code, spans in statement_lines(path):
            picked = mutate(seed, path, number, code, spans)
            if picked is None:
                continue
            operator, new_code = picked
            # the comment, if any, is kept as it was
            new_text = new_code + raw[number - 1][len(code):] if raw[number - 1].startswith(code) \
                else new_code
            result.append({
                "unit": unit, "file": path, "line": number,
                "class": "control" if is_control(code) else "data",
                "operator": operator, "old": text.strip(), "new": new_text.strip(),
                "test": UNITS[unit][1],
            })
    return result


# Drawing

def seed_stream(seed, label, size=1 << 16):
    """A fixed pseudo-random byte stream for shuf --random-source."""
    blocks = []
    counter = 0
    while len(blocks) * 32 < size:
        blocks.append(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
        counter += 1
    return b"".join(blocks)


def shuf_pick(items, count, seed, label):
    if count <= 0 or not items:
        return []
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "source")
        listing = os.path.join(tmp, "lines")
        with open(source, "wb") as handle:
            handle.write(seed_stream(seed, label))
        with open(listing, "w") as handle:
            handle.write("".join(item + "\n" for item in items))
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing],
                             check=True, capture_output=True, text=True).stdout
    return out.split()


def allocate(sizes, total, minimum):
    """Counts proportional to sizes, at least minimum each, summing to total."""
    grand = sum(sizes.values())
    quota = {u: total * n / grand for u, n in sizes.items()}
    counts = {u: max(minimum, min(n, int(quota[u]))) for u, n in sizes.items()}
    while sum(counts.values()) < total:
        spare = [u for u in sizes if counts[u] < sizes[u]]
        if not spare:
            break
        counts[max(spare, key=lambda u: (quota[u] - counts[u], u))] += 1
    while sum(counts.values()) > total:
        spare = [u for u in sizes if counts[u] > minimum]
        if not spare:
            break
        counts[min(spare, key=lambda u: (quota[u] - counts[u], u))] -= 1
    return counts


def read_table(path):
    rows, seeds = [], set()
    if not os.path.exists(path):
        return rows, seeds
    with open(path) as handle:
        for text in handle.read().splitlines():
            if text.startswith("# draw seed "):
                seeds.add(text.split()[3].rstrip(":"))
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows, seeds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="draw seed, never reused")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--minimum", type=int, default=2, help="rows per unit at least")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--list", action="store_true",
                        help="print the eligible lines and counts, write nothing")
    args = parser.parse_args()

    rows, seeds = read_table(args.table)
    if args.seed in seeds and not args.list:
        sys.exit(f"draw seed {args.seed} was used already; a new draw needs a new seed")
    taken = {(row["file"], row["line"]) for row in rows}

    units = [u for u in args.units.split(",") if unit_files(u)]
    missing = [u for u in args.units.split(",") if u not in units]
    if missing:
        print(f"no RTL present for {', '.join(missing)}; not drawn", file=sys.stderr)

    pool = {}
    for unit in units:
        lines = [e for e in eligible(unit, args.seed) if (e["file"], str(e["line"])) not in taken]
        pool[unit] = {"control": [e for e in lines if e["class"] == "control"],
                      "data": [e for e in lines if e["class"] == "data"]}

    sizes = {u: len(p["control"]) + len(p["data"]) for u, p in pool.items()}
    counts = allocate(sizes, args.count, args.minimum)

    # half control overall; odd unit counts take the extra control row where the share is lowest
    control = {u: min(counts[u] // 2, len(pool[u]["control"])) for u in units}
    for unit in units:
        control[unit] = max(control[unit], counts[unit] - len(pool[unit]["data"]))
    while sum(control.values()) < args.count // 2:
        spare = [u for u in units if control[u] < min(counts[u], len(pool[u]["control"]))]
        if not spare:
            break
        control[min(spare, key=lambda u: (control[u] / counts[u], u))] += 1

    if args.list:
        for unit in units:
            print(f"{unit}: {sizes[unit]} eligible ({len(pool[unit]['control'])} control), "
                  f"draw {counts[unit]} ({control[unit]} control)")
            for entry in pool[unit]["control"] + pool[unit]["data"]:
                print(f"  {entry['file']}:{entry['line']} {entry['class']} {entry['operator']}: "
                      f"{entry['old']}  ->  {entry['new']}")
        return

    drawn = []
    for unit in units:
        for kind, number in (("control", control[unit]), ("data", counts[unit] - control[unit])):
            by_key = {f"{e['file']}:{e['line']}": e for e in pool[unit][kind]}
            for key in shuf_pick(sorted(by_key), number, args.seed, f"{unit}:{kind}"):
                drawn.append(by_key[key])

    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    new_file = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_file:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        first = next_id
        lines = []
        for entry in drawn:
            entry["id"] = f"M{next_id:03d}"
            next_id += 1
            lines.append("\t".join(str(entry[c]).replace("\t", " ") for c in COLUMNS))
        handle.write(f"# draw seed {args.seed}: M{first:03d} to M{next_id - 1:03d}, "
                     f"{sum(e['class'] == 'control' for e in drawn)} control\n")
        handle.write("\n".join(lines) + "\n")
    for unit in units:
        print(f"{unit}: {counts[unit]} rows ({control[unit]} control) from {sizes[unit]} lines")
    print(f"{len(drawn)} rows appended to {os.path.relpath(args.table, ROOT)}")


if __name__ == "__main__":
    main()
