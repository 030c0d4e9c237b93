#!/usr/bin/env python3
# Undriven variable check

import re
import sys

# Undriven variables reach the netlist as buffers from an undefined constant
UNDEFINED = re.compile(r"\b\d+'[01xz]*x")


def main():
    if len(sys.argv) != 2:
        print("usage: check_undriven.py BUFFERS.il")
        return 2
    try:
        lines = open(sys.argv[1]).read().splitlines()
    except OSError as error:
        print(f"elab: cannot read the buffer list: {error}")
        return 1

    # Walk the buffer cells and keep those fed by an undefined value
    found = []
    cells = 0
    source = ""
    cell = None
    for line in lines:
        line = line.strip()
        if line.startswith("attribute \\src"):
            source = line.split(None, 2)[2]
        elif line.startswith("cell $buf"):
            cell = {"source": source, "input": "", "output": ""}
            cells += 1
        elif cell is not None and line.startswith("connect \\A "):
            cell["input"] = line[len("connect \\A "):]
        elif cell is not None and line.startswith("connect \\Y "):
            cell["output"] = line[len("connect \\Y "):]
        elif cell is not None and line == "end":
            if UNDEFINED.search(cell["input"]):
                found.append(cell)
            cell = None
            source = ""

    print(f"elab: {cells} buffers read, {len(found)} driven by an undefined value")
    for cell in found:
        print(f"elab: undriven {cell['output']} at {cell['source']}")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
