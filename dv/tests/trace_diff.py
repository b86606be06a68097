#!/usr/bin/env python3
"""Compares two traces of one program from different simulators: trace_diff.py <old> <new>.
The data of the two may sit at different addresses; an operand or store address inside the
old data is moved by the distance between the two first mem lines. Instructions are paired by
their words in program order, and every difference of operand, response value, whole register
state after the instruction, stored bytes or fflags is printed. Exit code 1 when any differs."""
import difflib
import pathlib
import re
import sys


def read(path):
    data_lines, steps = [], []
    for text in pathlib.Path(path).read_text().splitlines():
        body, _, comment = text.partition("#")
        fields = body.split()
        if not fields:
            continue
        if fields[0] == "mem":
            data_lines.append((int(fields[1], 16), fields[2]))
            continue
        step = {"insn": int(fields[0], 16), "rs1": int(fields[1], 16), "rs2": int(fields[2], 16),
                "frm": int(fields[3]), "vxrm": int(fields[4]), "x": None, "v": {}, "m": {},
                "text": comment.strip()}
        for field in fields[5:]:
            name, _, value = field.partition("=")
            if name == "x":
                step["x"] = int(value, 16)
            elif name[0] == "v":
                step["v"][int(name[1:])] = int(value, 16)
            elif name[0] == "m":
                for k in range(len(value) // 2):
                    step["m"][int(name[1:], 16) + k] = int(value[2 * k:2 * k + 2], 16)
            else:
                sys.exit(f"{path}: unknown field {field}")
        flags = re.search(r"fflags (?:after |[0-9a-f]+ to )([0-9a-f]+)", comment)
        step["fflags"] = int(flags.group(1), 16) if flags else None
        step["skipped"] = "not run on" in comment
        steps.append(step)
    return data_lines, steps


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    old_data, old = read(sys.argv[1])
    new_data, new = read(sys.argv[2])
    old_base, new_base = old_data[0][0], new_data[0][0]
    old_end = old_data[-1][0] + len(old_data[-1][1]) // 2
    if [d for _, d in old_data] != [d for _, d in new_data]:
        print("data differs")

    def moved(value):
        return value - old_base + new_base if old_base <= value < old_end else value

    matcher = difflib.SequenceMatcher(None, [s["insn"] for s in old], [s["insn"] for s in new],
                                      autojunk=False)
    differences = 0
    old_regs, new_regs = [0] * 32, [0] * 32
    pairs = []
    for tag, i1, i2, j1, j2 in matcher.get_opcodes():
        if tag == "equal":
            pairs += [(old[i1 + k], new[j1 + k]) for k in range(i2 - i1)]
        else:
            for step in old[i1:i2]:
                print(f"only in {sys.argv[1]}: {step['text']}")
                pairs.append((step, None))
            for step in new[j1:j2]:
                print(f"only in {sys.argv[2]}: {step['text']}")
                pairs.append((None, step))
            differences += 1
    for a, b in pairs:
        if a:
            for reg, value in a["v"].items():
                old_regs[reg] = value
        if b:
            for reg, value in b["v"].items():
                new_regs[reg] = value
        if not (a and b):
            continue
        found = []
        for key in ("rs1", "rs2", "x"):
            if a[key] is not None and b[key] is not None and moved(a[key]) != b[key]:
                found.append(f"{key} 0x{a[key]:x} against 0x{b[key]:x}")
            elif (a[key] is None) != (b[key] is None):
                found.append(f"{key} {a[key]} against {b[key]}")
        for key in ("frm", "vxrm", "fflags"):
            if a[key] != b[key]:
                found.append(f"{key} {a[key]} against {b[key]}")
        for reg in range(32):
            if old_regs[reg] != new_regs[reg]:
                found.append(f"v{reg} {old_regs[reg]:0128x} against {new_regs[reg]:0128x}")
        old_store = {moved(address): value for address, value in a["m"].items()}
        if old_store != b["m"]:
            found.append(f"stores {sorted(old_store.items())} against {sorted(b['m'].items())}")
        if found:
            differences += 1
            print(f"{b['text']}:")
            for text in found:
                print(f"  {text}")
            # report a register once, then follow the new trace
            old_regs = list(new_regs)
    print(f"{differences} differences in {len(pairs)} instructions")
    sys.exit(1 if differences else 0)


if __name__ == "__main__":
    main()
