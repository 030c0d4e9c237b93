#!/usr/bin/env python3
# Store and window bank load of regular error patterns

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "corr_router"))

from router_ref import HALF, N, NDEC, STORE_BANKS, flip_bank, store_bank  # noqa: E402

LINE_BITS = 512
BURST_STEP = 241


def plain_bank(codeword):
    """Store bank of the previous layout, the low five bits of the codeword."""
    return codeword % STORE_BANKS


def patterns():
    """Every instance of each regular pattern as the (row, column) bits of one block."""
    for lane in range(32):
        yield "line lane", {(row, column) for row in range(N) for column in range(lane, N, 32)}
    for column in range(N):
        yield "column", {(row, column) for row in range(N)}
    for row in range(N):
        yield "row", {(row, column) for column in range(N)}
    for start in range(0, N * N - LINE_BITS + 1, BURST_STEP):
        yield "burst", {divmod(index, N) for index in range(start, start + LINE_BITS)}


def most_entries(edges, t):
    """Most distinct entries reached when every source codeword corrects at most t of its bits."""
    sources = sorted({source for source, _ in edges})
    reach = {source: sorted({entry for other, entry in edges if other == source}) for source in sources}
    owner = {}

    def augment(slot, seen):
        for entry in reach[slot[0]]:
            if entry in seen:
                continue
            seen.add(entry)
            if entry not in owner or augment(owner[entry], seen):
                owner[entry] = slot
                return True
        return False

    for source in sources:
        for copy in range(t):
            augment((source, copy), set())
    return len(owner)


def group_most(bits, key_of, t):
    """Most entries one group sends to one bank, over every group and bank."""
    cells = {}
    for row, column in bits:
        group, bank, source, entry = key_of(row, column)
        cells.setdefault((group, bank), []).append((source, entry))
    return max(most_entries(edges, t) for edges in cells.values())


def loads(bits, t):
    """Store and window loads of one pattern, each the worse of its row-part and column-part view.

    A bit (r, c) is corrected by row codeword r, which updates codeword c of the next pair and
    flips half-row 2r + h as its own entry, or by column codeword c, which updates codeword r of
    the previous pair and flips one byte of half-row 2r + h, shared by the eight columns of a group.
    """
    def store(bank_of):
        row_part = group_most(bits, lambda r, c: (r // NDEC, bank_of(c), r, c), t)
        column_part = group_most(bits, lambda r, c: (c // NDEC, bank_of(r), c, r), t)
        return max(row_part, column_part)

    window = 0
    for slot in (0, 1):
        def halfrow(r, c):
            return 2 * r + int(c >= HALF)
        row_part = group_most(bits, lambda r, c: (r // NDEC, flip_bank(slot, halfrow(r, c)), r, (r, c)), t)
        column_part = group_most(
            bits, lambda r, c: (c // NDEC, flip_bank(slot, halfrow(r, c)), c, (halfrow(r, c), c // NDEC)), t)
        window = max(window, row_part, column_part)
    return store(plain_bank), store(store_bank), window


def judge(t):
    """Print the loads at t corrections a codeword and return the failures."""
    worst = {}
    for name, bits in patterns():
        values = loads(bits, t)
        entry = worst.setdefault(name, [0, 0, 0])
        for position, value in enumerate(values):
            entry[position] = max(entry[position], value)
    print(f"most entries one group sends to one bank, t = {t} corrections a codeword")
    print("pattern    plain store  interleaved store  window")
    for name, entry in worst.items():
        print(f"{name:10} {entry[0]:11d} {entry[1]:18d} {entry[2]:7d}", flush=True)

    # One codeword can always send t entries to one bank, and a 512-bit burst touches up to three
    # rows, so only a load above that is a pattern that the bank function aims at one bank
    failures = []
    for name, entry in worst.items():
        limit = 3 * t if name == "burst" else t
        if entry[1] > limit:
            failures.append(f"t = {t}, {name}: {entry[1]} entries a group in one store bank, above {limit}")
        if entry[2] > limit:
            failures.append(f"t = {t}, {name}: {entry[2]} entries a group in one window bank, above {limit}")
    if worst["line lane"][0] <= t:
        failures.append(f"t = {t}: the plain store layout shows no line-lane load, so the measure is broken")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--t", default="1,4", help="comma-separated corrections a codeword")
    options = parser.parse_args()
    failures = []
    for t in (int(value) for value in options.t.split(",")):
        failures += judge(t)
    for failure in failures:
        print(failure)
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
