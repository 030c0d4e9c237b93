#!/usr/bin/env python3
# Syndrome engine golden model and trace checker

import json
import pathlib
import sys

import galois
import numpy as np

N = 480
W = 512
WORDS = N * N // W
CW_LEN = 2 * N
ROW_LATENCY = 5
M = 10
ORDER = (1 << M) - 1
POWERS = (1, 3, 5, 7)
CHECKED = {0: 3, 1: 4}
MAX_REPORTS = 10

GF = galois.GF(2**M, irreducible_poly=0x409)
ALPHA = GF(2)

# Weight of position p for S_j, position p has degree 959 - p
DEGREES = CW_LEN - 1 - np.arange(CW_LEN)
WEIGHTS = np.stack([(ALPHA ** ((power * DEGREES) % ORDER)).view(np.ndarray).astype(np.int64) for power in POWERS])


class CheckError(Exception):
    pass


def syndromes(codeword):
    # S1, S3, S5, S7 as field integers
    ones = np.nonzero(codeword)[0]
    return tuple(int(np.bitwise_xor.reduce(WEIGHTS[index, ones], initial=0)) for index in range(len(POWERS)))


def pack_syndromes(values):
    packed = 0
    for index, value in enumerate(values):
        packed |= value << (M * index)
    return packed


def unpack_syndromes(packed):
    return tuple(packed >> (M * index) & ((1 << M) - 1) for index in range(len(POWERS)))


def bits_of(value, width):
    return np.array([(value >> index) & 1 for index in range(width)], dtype=np.uint8)


def int_of(bits):
    return int("".join(str(int(bit)) for bit in bits[::-1]), 2)


def check_field():
    # The weights must match the field of the specification
    if int(ALPHA**ORDER) != 1 or any(int(ALPHA**power) == 1 for power in (3, 11, 31, 33, 93, 341)):
        raise CheckError("alpha is not primitive in GF(2^10)")
    if int(ALPHA**10) != 0b1001:
        raise CheckError("alpha^10 is not alpha^3 + 1")
    print("field GF(2^10) with x^10 + x^3 + 1 from galois, alpha primitive")


def read_trace(path):
    resets, words, outputs = [], [], {}
    stimulus = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "S" and len(fields) == 2:
            stimulus = fields[1]
        elif fields[0] == "R" and len(fields) == 2:
            resets.append(int(fields[1]))
        elif fields[0] == "W" and len(fields) == 4:
            words.append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
        elif fields[0] == "O" and len(fields) == 9:
            cycle, lane = int(fields[1]), int(fields[2])
            outputs[(cycle, lane)] = {
                "row_valid": int(fields[3]),
                "row": int(fields[4]),
                "bits": int(fields[5], 16),
                "syn_valid": int(fields[6]),
                "codeword": int(fields[7]),
                "value": int(fields[8], 16),
            }
        else:
            raise CheckError(f"trace line {number} does not parse: {line[:80]}")
    if stimulus is None:
        raise CheckError("trace names no stimulus")
    return stimulus, resets, words, outputs


class Golden:
    """Row assembly by stream position and syndromes by definition."""

    def __init__(self):
        self.expected = {}
        self.block = -1
        self.reset()

    def reset(self):
        self.open = False
        self.next_index = 0
        self.stream = np.zeros(N * N, dtype=np.uint8)
        self.current = np.zeros((N, N), dtype=np.uint8)
        self.previous = np.zeros((N, N), dtype=np.uint8)

    def apply_reset(self, cycle):
        # Rows still in the pipeline when reset asserts are lost
        for key in [key for key in self.expected if key[0] >= cycle]:
            del self.expected[key]
        self.reset()

    def word(self, cycle, index, data):
        if index == 0:
            self.block += 1
            self.open = True
            self.previous = self.current
            self.current = np.zeros((N, N), dtype=np.uint8)
            self.stream[:] = 0
        elif not self.open:
            return
        elif index != self.next_index:
            raise CheckError(f"cycle {cycle}: word {index} out of order, {self.next_index} expected")
        self.next_index = index + 1

        start = W * index
        self.stream[start:start + W] = bits_of(data, W)
        rows = [row for row in range(N) if start <= N * row + N - 1 < start + W]
        for lane, row in enumerate(rows):
            bits = self.stream[N * row:N * row + N].copy()
            self.current[row] = bits
            codeword = np.concatenate([self.previous[:, row], bits])
            self.expected[(cycle + ROW_LATENCY, lane)] = {
                "row": row,
                "bits": int_of(bits),
                "syn": syndromes(codeword),
                "block": self.block,
            }


def compare(golden, outputs, blocks):
    errors = []
    zero_checked = 0
    zero_expected = 0
    zero_blocks = {entry["block"]: entry["code"] for entry in blocks if entry["kind"] == "encoded"}

    for key in sorted(set(golden.expected) | set(outputs)):
        cycle, lane = key
        want = golden.expected.get(key)
        got = outputs.get(key)
        if want is None:
            errors.append(f"cycle {cycle} lane {lane}: unexpected row {got['row']}")
            continue
        if got is None:
            errors.append(f"cycle {cycle} lane {lane}: row {want['row']} of block {want['block']} missing")
            continue
        if not (got["row_valid"] and got["syn_valid"]):
            errors.append(f"cycle {cycle} lane {lane}: valid flags {got['row_valid']} {got['syn_valid']}")
        if got["row"] != want["row"] or got["codeword"] != want["row"]:
            errors.append(f"cycle {cycle} lane {lane}: row {got['row']} codeword {got['codeword']}, row {want['row']} expected")
        if got["bits"] != want["bits"]:
            errors.append(f"cycle {cycle} lane {lane}: bits of row {want['row']} differ")
        got_syn = unpack_syndromes(got["value"])
        if got_syn != want["syn"]:
            errors.append(f"cycle {cycle} lane {lane}: row {want['row']} syndromes {got_syn}, {want['syn']} expected")

        # Encoded pairs must decode as clean codewords, S7 ignored in T3
        code = zero_blocks.get(want["block"])
        if code is not None:
            zero_expected += 1
            used = CHECKED[code]
            if any(want["syn"][:used]):
                errors.append(f"block {want['block']} row {want['row']}: golden syndromes {want['syn']} of an encoded pair")
            if any(got_syn[:used]):
                errors.append(f"block {want['block']} row {want['row']}: syndromes {got_syn} of an encoded pair")
            else:
                zero_checked += 1
    return errors, zero_checked, zero_expected


def check(out):
    stimulus, resets, words, outputs = read_trace(out / "trace.txt")
    blocks_path = (out / stimulus).resolve().parent / "blocks.json"
    blocks = json.loads(blocks_path.read_text())
    print(f"trace: {len(words)} words, {len(resets)} reset cycles, {len(outputs)} lane outputs")

    # Replay the trace in cycle order
    golden = Golden()
    events = [(cycle, 0, None) for cycle in resets] + [(cycle, 1, (index, data)) for cycle, index, data in words]
    for cycle, kind, payload in sorted(events, key=lambda event: (event[0], event[1])):
        if kind == 0:
            golden.apply_reset(cycle)
        else:
            golden.word(cycle, *payload)
    if golden.block + 1 != len(blocks):
        raise CheckError(f"trace holds {golden.block + 1} blocks, stimulus {len(blocks)}")

    # Cross-check the golden row count against the stimulus, a reset may cut rows in flight
    for entry in blocks:
        rows = sum(1 for want in golden.expected.values() if want["block"] == entry["block"])
        if rows > entry["rows"] or (rows < entry["rows"] and not entry["cut_by_reset"]):
            raise CheckError(f"golden expects {rows} rows of block {entry['block']}, stimulus completes {entry['rows']}")
    print(f"golden: {len(blocks)} blocks, {len(golden.expected)} rows")

    errors, zero_checked, zero_expected = compare(golden, outputs, blocks)
    for error in errors[:MAX_REPORTS]:
        print(error)
    if len(errors) > MAX_REPORTS:
        print(f"... {len(errors) - MAX_REPORTS} more")
    print(f"rows compared: {len(golden.expected)}, mismatches: {len(errors)}")
    print(f"encoded pair codewords with zero syndromes: {zero_checked} of {zero_expected}")
    if zero_expected == 0:
        raise CheckError("no encoded pair in the stimulus")
    return not errors


def main():
    if len(sys.argv) != 2:
        print("usage: check_syndrome_engine.py BUILD_DIR")
        print("TEST FAILED")
        return 1
    try:
        check_field()
        passed = check(pathlib.Path(sys.argv[1]))
    except (CheckError, OSError, ValueError) as error:
        print(f"check failed: {error}")
        passed = False
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
