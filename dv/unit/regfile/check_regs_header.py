#!/usr/bin/env python3
# Register header consistency check

import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "interface.rst"
PACKAGE = ROOT / "rtl" / "pkg" / "plm_pkg.sv"
HEADER = ROOT / "sw" / "include" / "plm_fec_regs.h"
PREFIX = "PLM_FEC_"


class CheckError(Exception):
    pass


def list_tables(text):
    # Split every list-table of the document into rows of cells
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
                line = lines[index]
                stripped = line.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


def literal(cell):
    match = re.fullmatch(r"``(\w+)``", cell.strip())
    if not match:
        raise CheckError(f"cannot read a name from table cell {cell!r}")
    return match.group(1)


def doc_registers(text):
    # Find the register table by its header row
    for rows in list_tables(text):
        if rows and rows[0][:4] == ["Address", "Name", "Access", "Reset"]:
            registers = {}
            for row in rows[1:]:
                if len(row) != 5:
                    raise CheckError(f"register row with {len(row)} cells: {row}")
                registers[literal(row[1])] = {
                    "address": int(row[0], 16),
                    "access": row[2],
                    "reset": int(row[3], 16),
                    "content": row[4],
                }
            return registers
    raise CheckError("register table not found in doc/interface.rst")


def doc_interrupts(text):
    for rows in list_tables(text):
        if rows and rows[0][:2] == ["Bit", "Source"]:
            return {literal(row[1]): int(row[0]) for row in rows[1:]}
    raise CheckError("interrupt table not found in doc/interface.rst")


def doc_field_masks(content):
    # Collect the bit ranges named in a Content cell
    masks = set()
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]", content):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        masks.add(((1 << (high - low + 1)) - 1) << low)
    return masks


def package_values(text):
    addresses = {}
    for match in re.finditer(r"localparam\s+logic\s+\[PLM_APB_AW-1:0\]\s+PLM_REG_(\w+)\s*=\s*12'h([0-9A-Fa-f_]+)\s*;", text):
        addresses[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    id_match = re.search(r"PLM_ID_VALUE\s*=\s*32'h([0-9A-Fa-f_]+)\s*;", text)
    passes_match = re.search(r"PLM_RX_PASSES_RESET\s*=\s*(\w+)\s*;", text)
    enum_match = re.search(r"typedef enum int unsigned \{([^}]*)\}\s*plm_irq_e;", text)
    if not (addresses and id_match and passes_match and enum_match):
        raise CheckError("register constants not found in rtl/pkg/plm_pkg.sv")
    passes = passes_match.group(1)
    if not passes.isdigit():
        reference = re.search(rf"localparam int unsigned {passes}\s*=\s*(\d+)\s*;", text)
        if not reference:
            raise CheckError(f"cannot resolve {passes}")
        passes = reference.group(1)
    interrupts = {name: int(bit) for name, bit in re.findall(r"PLM_IRQ_(\w+)\s*=\s*(\d+)", enum_match.group(1))}
    return addresses, int(id_match.group(1).replace("_", ""), 16), int(passes), interrupts


def header_values(text):
    values = {}
    for line in text.splitlines():
        if line.startswith("#define") and not line.strip().endswith("_H"):
            match = re.fullmatch(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", line.strip())
            if not match:
                raise CheckError(f"unparsed header line: {line.strip()}")
            values[match.group(1)] = int(match.group(2), 0)
    return values


def compiled_header_values(names):
    # Let the C compiler evaluate every macro as a cross-check of the parser
    compiler = shutil.which("cc")
    if compiler is None:
        raise CheckError("no C compiler (cc) found")
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "dump.c"
        program = pathlib.Path(folder) / "dump"
        body = "".join(f'  printf("{name} %lu\\n", (unsigned long)({name}));\n' for name in names)
        source.write_text(f'#include <stdio.h>\n#include "plm_fec_regs.h"\nint main(void)\n{{\n{body}  return 0;\n}}\n')
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(HEADER.parent),
                                "-o", str(program), str(source)], capture_output=True, text=True)
        if build.returncode != 0:
            raise CheckError("header does not compile: " + build.stderr.strip())
        output = subprocess.run([str(program)], capture_output=True, text=True, check=True).stdout
    return {name: int(value) for name, value in (line.split() for line in output.splitlines())}


def main():
    failures = []

    def expect(condition, message):
        if not condition:
            failures.append(message)

    print("reading doc/interface.rst, rtl/pkg/plm_pkg.sv and sw/include/plm_fec_regs.h")
    doc_text = DOC.read_text()
    registers = doc_registers(doc_text)
    interrupts = doc_interrupts(doc_text)
    package_addresses, package_id, package_passes, package_interrupts = package_values(PACKAGE.read_text())
    header = header_values(HEADER.read_text())
    print(f"{len(registers)} registers and {len(interrupts)} interrupt sources in the specification")

    print("comparing the header with the C compiler's view of it")
    compiled = compiled_header_values(sorted(header))
    for name, value in header.items():
        expect(compiled.get(name) == value, f"{name}: parsed {value:#x}, compiled {compiled.get(name)}")

    print("checking addresses and reset values")
    for name, entry in registers.items():
        expect(header.get(f"{PREFIX}{name}_ADDR") == entry["address"], f"{name}: header address")
        expect(header.get(f"{PREFIX}{name}_RESET") == entry["reset"], f"{name}: header reset value")
        package_name = name[len("RX_"):] if name.startswith("RX_CNT_") else name
        expect(package_addresses.get(package_name) == entry["address"], f"{name}: package address PLM_REG_{package_name}")
    expect(package_id == registers["ID"]["reset"], "PLM_ID_VALUE differs from the ID reset value")
    expect(package_passes == registers["RX_PASSES"]["reset"], "PLM_RX_PASSES_RESET differs from the RX_PASSES reset value")
    documented = {name[len("RX_"):] if name.startswith("RX_CNT_") else name for name in registers}
    for name in package_addresses:
        expect(name in documented, f"package register PLM_REG_{name} is not in the specification")
    for name in header:
        if name.endswith("_ADDR") or name.endswith("_RESET"):
            register = name[len(PREFIX):].rsplit("_", 1)[0]
            expect(register in registers, f"header macro {name} names no register of the specification")

    print("checking interrupt bits")
    expect(set(interrupts) == set(package_interrupts), "interrupt sources differ between specification and package")
    all_mask = 0
    for source, bit in interrupts.items():
        expect(package_interrupts.get(source) == bit, f"PLM_IRQ_{source} bit")
        expect(header.get(f"{PREFIX}IRQ_{source}_SHIFT") == bit, f"{PREFIX}IRQ_{source}_SHIFT")
        expect(header.get(f"{PREFIX}IRQ_{source}_MASK") == 1 << bit, f"{PREFIX}IRQ_{source}_MASK")
        all_mask |= 1 << bit
    expect(header.get(f"{PREFIX}IRQ_ALL_MASK") == all_mask, f"{PREFIX}IRQ_ALL_MASK")

    print("checking field shifts and masks")
    for name, value in header.items():
        if name.endswith("_MASK") and name != f"{PREFIX}IRQ_ALL_MASK":
            shift_name = name[: -len("_MASK")] + "_SHIFT"
            expect(shift_name in header, f"{name} has no {shift_name}")
            shift = header.get(shift_name, 0)
            expect(value != 0 and (value >> shift) & 1 and ((value >> shift) + 1) & (value >> shift) == 0,
                   f"{name} is not one contiguous field starting at bit {shift}")
    for name, entry in registers.items():
        documented_masks = doc_field_masks(entry["content"])
        if not documented_masks:
            continue
        field_prefix = f"{PREFIX}{name}_"
        header_masks = set()
        for macro, value in header.items():
            if macro.startswith(field_prefix) and macro.endswith("_MASK"):
                field = macro[len(field_prefix):]
                if not any(f"{PREFIX}{other}_" != field_prefix and macro.startswith(f"{PREFIX}{other}_")
                           and len(other) > len(name) for other in registers):
                    header_masks.add(value)
        expect(header_masks == documented_masks,
               f"{name}: header fields {sorted(map(hex, header_masks))} differ from {sorted(map(hex, documented_masks))}")
    expect(header.get(f"{PREFIX}RX_PASSES_MAX") == 5, "RX_PASSES_MAX")
    expect(header.get(f"{PREFIX}RX_CNT_MAX") == 0xFFFFFFFF, "RX_CNT_MAX")

    for message in failures:
        print("ERROR " + message)
    print(f"{len(failures)} mismatches")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, subprocess.SubprocessError, ValueError, KeyError) as error:
        print(f"ERROR {error}")
        print("TEST FAILED")
        sys.exit(1)
