#!/usr/bin/env python3
"""Write the file list of the design with every named unit reduced to its header."""

import argparse
import re
import sys
from pathlib import Path

COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
MODULE = re.compile(r"\bmodule\s+(\w+)")


def read_list(path, files):
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            read_list(line[2:].strip(), files)
        elif line.startswith(("+", "-")):
            sys.exit(f"{path}: option {line} is not handled here")
        else:
            files.append(line)


def balanced(text, start):
    """Index just past the parenthesis group that opens at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced parentheses")


def split_top(text):
    """Split on the commas outside any bracket."""
    items, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current)
            current = ""
        else:
            current += char
    items.append(current)
    return items


def stub(text, name):
    match = re.search(r"\bmodule\s+" + name + r"\b", text)
    position = match.end()
    parameters = []
    while True:
        while text[position].isspace():
            position += 1
        if text.startswith("import", position):
            position = text.index(";", position) + 1
        elif text[position] == "#":
            start = text.index("(", position)
            position = balanced(text, start)
            for item in split_top(text[start + 1 : position - 1]):
                if "=" in item:
                    parameters.append(re.findall(r"\w+", item.split("=")[0])[-1])
        elif text[position] == "(":
            position = balanced(text, position)
            position = text.index(";", position) + 1
            break
        else:
            raise ValueError(f"unexpected text in the header of {name}")

    # The parameters of each instance, read back from the netlist to pick the
    # port arcs of the elaboration that had the same values
    values = " ".join(f"{parameter}=%0d" for parameter in parameters)
    arguments = "".join(f", {parameter}" for parameter in parameters)
    marker = f'  (* elab_param = $sformatf("{values}"{arguments}) *) wire elab_marker;\n'
    return text[:position] + "\n\n" + marker + "\nendmodule\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    files = []
    read_list(args.list, files)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    found = set()
    listed = []
    for name in files:
        text = COMMENT.sub(lambda m: re.sub(r"[^\n]", " ", m.group(0)), Path(name).read_text())
        units = [unit for unit in MODULE.findall(text) if unit in args.units]
        if not units:
            listed.append(name)
            continue
        if len(MODULE.findall(text)) != 1:
            sys.exit(f"{name}: a unit shares its file with another module")
        unit = units[0]
        found.add(unit)
        path = out / f"{unit}.sv"
        path.write_text(stub(text, unit))
        listed.append(str(path))

    missing = sorted(set(args.units) - found)
    if missing:
        sys.exit(f"no source file defines {' '.join(missing)}")
    (out / "stubs.f").write_text("".join(f"{name}\n" for name in listed))


if __name__ == "__main__":
    main()
