#!/usr/bin/env python3
# Undriven variable check

import argparse
import re
import sys

# Undriven variables reach the netlist as buffers from an undefined constant
UNDEFINED = re.compile(r"\b\d+'[01xz]*x")


def check_buffers(lines):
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
    return len(found)


def check_boxes(lines):
    # Find the input ports of the black-box modules and the cells that use them
    inputs = {}
    cells = []
    module = None
    cell = None
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "module":
            module = fields[1]
        elif fields[0] == "wire" and module is not None and "input" in fields:
            inputs.setdefault(module, set()).add(fields[-1])
        elif fields[0] == "cell":
            cell = {"type": fields[1], "name": fields[2], "connections": {}}
            cells.append(cell)
        elif fields[0] == "connect" and cell is not None:
            cell["connections"][fields[1]] = " ".join(fields[2:])
        elif fields[0] == "end":
            if cell is not None:
                cell = None
            else:
                module = None

    # Every input of a black box must be connected to a defined value
    problems = 0
    boxed = [cell for cell in cells if cell["type"] in inputs]
    for cell in boxed:
        for port in sorted(inputs[cell["type"]]):
            value = cell["connections"].get(port)
            if value is None or UNDEFINED.search(value):
                print(f"elab: input {port} of {cell['name']} is open or undefined")
                problems += 1
    print(f"elab: {len(boxed)} black-box cells read, {problems} open or undefined inputs")
    if not boxed:
        print("elab: no black-box cell found")
        problems += 1
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("buffers", nargs="?", help="RTLIL file of the buffer cells")
    parser.add_argument("--boxes", help="RTLIL file of the black-box modules and their cells")
    options = parser.parse_args()
    if not options.buffers and not options.boxes:
        parser.error("give a buffer file, a black-box file or both")
    try:
        buffers = open(options.buffers).read().splitlines() if options.buffers else None
        boxes = open(options.boxes).read().splitlines() if options.boxes else None
    except OSError as error:
        print(f"elab: cannot read the netlist: {error}")
        return 1

    problems = 0
    if buffers is not None:
        problems += check_buffers(buffers)
    if boxes is not None:
        problems += check_boxes(boxes)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
