#!/usr/bin/env python3
# Component decoder table generator

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
OUTPUT = ROOT / "rtl" / "rx" / "plm_bch_tables_pkg.sv"

M = 10
SIZE = 1 << M
ORDER = SIZE - 1
POLY = 0x409
CODEWORD_LENGTH = 960
HALF = (ORDER + 1) // 2

EXP = [0] * (2 * ORDER)
LOG = [0] * SIZE


def build_field():
    value = 1
    for exponent in range(ORDER):
        EXP[exponent] = value
        LOG[value] = exponent
        value <<= 1
        if value & SIZE:
            value ^= POLY
    for exponent in range(ORDER, 2 * ORDER):
        EXP[exponent] = EXP[exponent - ORDER]


def mul(lhs, rhs):
    if lhs == 0 or rhs == 0:
        return 0
    return EXP[LOG[lhs] + LOG[rhs]]


def power(value, exponent):
    if value == 0:
        return 0
    return EXP[(LOG[value] * exponent) % ORDER]


def inverse(value):
    return power(value, ORDER - 1)


def trace(value):
    total = 0
    for _ in range(M):
        total ^= value
        value = mul(value, value)
    return total


def apply(columns, value):
    result = 0
    for column in range(M):
        if value >> column & 1:
            result ^= columns[column]
    return result


def half_solver():
    # Pick a linear solution of y^2 + y = c on the trace-zero subspace
    solution = {}
    for value in range(SIZE):
        solution.setdefault(mul(value, value) ^ value, value)
    odd = next(column for column in range(M) if trace(1 << column))
    columns = []
    for column in range(M):
        basis = 1 << column
        if column == odd:
            columns.append(0)
        elif trace(basis):
            columns.append(solution[basis ^ (1 << odd)])
        else:
            columns.append(solution[basis])
    return columns


def cubic_tables():
    # Roots of v^3 + v + K, entry zero holds the kernel of t^4 + t
    roots = {}
    for value in range(SIZE):
        roots.setdefault(mul(mul(value, value), value) ^ value, []).append(value)
    first = [0] * SIZE
    second = [0] * SIZE
    valid = [0] * SIZE
    for index in range(1, SIZE):
        found = roots.get(index, [])
        if len(found) == 3:
            first[index], second[index], valid[index] = found[0], found[1], 1
    first[0], second[0], valid[0] = 1, EXP[ORDER // 3], 1
    return first, second, valid


def affine_tables(first, second, valid, solver):
    # Particular solution of t^4 + t^2 + K t = c and its two trace conditions
    matrices = [[0] * M for _ in range(SIZE)]
    checks = [[0, 0] for _ in range(SIZE)]
    for index in range(SIZE):
        if not valid[index]:
            continue
        kernel = first[index]
        product = mul(second[index], kernel ^ second[index])
        product_scale = mul(inverse(product), inverse(product))
        kernel_scale = mul(inverse(kernel), inverse(kernel))
        for column in range(M):
            basis = 1 << column
            middle = mul(product, apply(solver, mul(basis, product_scale)))
            matrices[index][column] = mul(kernel, apply(solver, mul(middle, kernel_scale)))
            checks[index][0] |= (trace(mul(basis, product_scale)) & 1) << column
            checks[index][1] |= (trace(mul(middle, kernel_scale)) & 1) << column
    return matrices, checks


def cube_tables():
    root = [0] * SIZE
    inverse_root = [0] * SIZE
    valid = [0] * SIZE
    for exponent in range(ORDER // 3):
        cube = EXP[3 * exponent]
        root[cube] = EXP[exponent]
        inverse_root[cube] = power(EXP[(ORDER - exponent) % ORDER], HALF)
        valid[cube] = 1
    return root, inverse_root, valid


def position_tables():
    position = [0] * SIZE
    in_range = [0] * SIZE
    for degree in range(CODEWORD_LENGTH):
        position[EXP[degree]] = CODEWORD_LENGTH - 1 - degree
        in_range[EXP[degree]] = 1
    return position, in_range


def power_table(exponent):
    return [power(value, exponent % ORDER) for value in range(SIZE)]


def element_array(name, kind, values, width, per_line=8):
    # List the entries of the packed table from the highest index down
    digits = (width + 3) // 4
    entries = [f"{width}'h{value:0{digits}x}" for value in reversed(values)]
    lines = []
    for start in range(0, len(entries), per_line):
        lines.append("      " + ", ".join(entries[start:start + per_line]))
    return f"  localparam {kind} {name} = {{\n" + ",\n".join(lines) + "\n  };\n"


def flag_array(name, values):
    return element_array(name, "gf_flags_t", values, 1, per_line=32)


def pack_columns(columns, width):
    word = 0
    for column, value in enumerate(columns):
        word |= value << (column * width)
    return word


def render():
    build_field()
    solver = half_solver()
    first, second, valid = cubic_tables()
    matrices, checks = affine_tables(first, second, valid, solver)
    cube_root, cube_inverse_root, cube_valid = cube_tables()
    position, in_range = position_tables()

    parts = [
        "// Component decoder constant tables\n",
        "// Generated by dv/unit/bch_dec/gen_tables.py, edit the generator and rerun it.\n",
        "// The tables are packed vectors listed from entry 1023 down to entry 0. Synthesis looks\n",
        "// them up through the multiplexer trees of plm_bch_pkg.\n",
        "\n",
        "package plm_bch_tables_pkg;\n",
        "\n",
        "  import plm_pkg::*;\n",
        "  import plm_gf_pkg::*;\n",
        "  import plm_bch_pkg::*;\n",
        "\n",
        f"  localparam gf_matrix_t HALF_SOLVER = {M * M}'h{pack_columns(solver, M):0{M * M // 4}x};\n",
        "\n",
        element_array("INVERSE_TABLE", "gf_table_t", power_table(ORDER - 1), M),
        "\n",
        element_array("INVERSE_CUBE_TABLE", "gf_table_t", power_table(ORDER - 3), M),
        "\n",
        element_array("FIVE_HALVES_TABLE", "gf_table_t", power_table(5 * HALF), M),
        "\n",
        element_array("INVERSE_ROOT_TABLE", "gf_table_t", power_table(ORDER - HALF), M),
        "\n",
        element_array("INVERSE_THREE_HALVES_TABLE", "gf_table_t", power_table(ORDER - (3 * HALF) % ORDER), M),
        "\n",
        element_array("SEVENTH_TABLE", "gf_table_t", power_table(7), M),
        "\n",
        element_array("CUBIC_FIRST_TABLE", "gf_table_t", first, M),
        "\n",
        element_array("CUBIC_SECOND_TABLE", "gf_table_t", second, M),
        "\n",
        flag_array("CUBIC_VALID_TABLE", valid),
        "\n",
        element_array("AFFINE_SOLVER_TABLE", "matrix_table_t",
                      [pack_columns(matrix, M) for matrix in matrices], M * M, per_line=2),
        "\n",
        element_array("AFFINE_CHECK_TABLE", "check_table_t",
                      [pack_columns(check, M) for check in checks], 2 * M, per_line=6),
        "\n",
        element_array("CUBE_ROOT_TABLE", "gf_table_t", cube_root, M),
        "\n",
        element_array("CUBE_ROOT_INVERSE_ROOT_TABLE", "gf_table_t", cube_inverse_root, M),
        "\n",
        flag_array("CUBE_VALID_TABLE", cube_valid),
        "\n",
        element_array("POSITION_TABLE", "position_table_t", position, M),
        "\n",
        flag_array("IN_RANGE_TABLE", in_range),
        "\n",
        "endpackage\n",
    ]
    return "".join(parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare with the committed package")
    options = parser.parse_args()

    print("building tables", flush=True)
    text = render()
    if options.check:
        if not OUTPUT.exists():
            print(f"missing {OUTPUT.relative_to(ROOT)}")
            print("TEST FAILED")
            return 1
        if OUTPUT.read_text() != text:
            print(f"{OUTPUT.relative_to(ROOT)} is out of date, rerun the generator")
            print("TEST FAILED")
            return 1
        print(f"{OUTPUT.relative_to(ROOT)} matches the generator")
        print("TEST PASSED")
        return 0
    OUTPUT.write_text(text)
    print(f"wrote {OUTPUT.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
