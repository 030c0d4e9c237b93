#!/usr/bin/env python3
# Decode loop trace checker

import json
import pathlib
import sys
from collections import defaultdict

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import frame, gf  # noqa: E402

N = frame.N
M = gf.M
HALF = N // 2
BLOCK_SLOTS = 8
PAIR_SLOTS = 7
PERIOD = frame.WORDS
MAX_REPORTED = 5


def pack(syn):
    syn = syn.astype(np.int64)
    return syn[:, 0] | syn[:, 1] << M | syn[:, 2] << 2 * M | syn[:, 3] << 3 * M


def pair_newer(period, slot):
    return period - (period - slot) % PAIR_SLOTS


class Trace:
    def __init__(self, path):
        self.stimulus = None
        self.flips = defaultdict(list)
        self.departing = defaultdict(list)
        self.store = defaultdict(dict)
        self.busy_at_dump = {}
        self.stats = {}
        self.coverage = {}
        self.errors = []
        self.complete = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "stimulus":
                self.stimulus = fields[1]
            elif kind == "F":
                self.flips[int(fields[1])].append((int(fields[2]), int(fields[3]), int(fields[4], 16)))
            elif kind == "D":
                self.departing[int(fields[1])].append(tuple(int(value) for value in fields[2:5]))
            elif kind == "S":
                self.store[int(fields[1])][int(fields[2])] = [int(value, 16) for value in fields[3:]]
            elif kind == "B":
                self.busy_at_dump[int(fields[1])] = int(fields[2])
            elif kind == "P":
                self.stats[int(fields[1])] = tuple(int(value) for value in fields[2:7])
            elif kind == "C":
                self.coverage[fields[1]] = int(fields[2])
            elif kind == "E":
                self.errors.append(line)
            elif kind == "END":
                self.complete = True
            else:
                raise ValueError(f"line {number} not understood: {line}")


def block_of_slot(period, slot):
    for index in range(period - BLOCK_SLOTS + 1, period + 1):
        if index % BLOCK_SLOTS == slot:
            return index
    raise AssertionError("no block for slot")


def main():
    out = pathlib.Path(sys.argv[1])
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= 40:
            print(f"  FAIL {text}", flush=True)

    trace = Trace(out / "trace.txt")
    if trace.stimulus is None or not trace.complete:
        print("trace is incomplete")
        print("TEST FAILED")
        return 1
    folder = (out / trace.stimulus).resolve().parent
    expected = np.load(folder / "expected.npz")
    meta = json.loads((folder / "meta.json").read_text())
    codes = [int(code) for code in expected["codes"]]
    marked = {int(index) for index in expected["marked"]}
    count = len(codes)
    print(f"checking {count} periods from {folder}", flush=True)

    model_flips = defaultdict(set)
    for period, block, row, column in expected["flips"]:
        model_flips[int(period)].add((int(block), int(row), int(column)))

    data = {index - 1: bits.copy() for index, bits in enumerate(expected["received"])}

    def pair_marked(newer):
        return newer - 1 < -1 or (newer - 1) in marked or newer in marked

    skipped_before = 0
    compared = 0
    flips_total = 0
    repeated = 0
    for period in range(count):
        if period not in trace.stats:
            fail(f"period {period}: no pass statistics")
            continue

        # Summary of the departing pair before this period's pass
        departing = period - 6
        reports = trace.departing.get(period, [])
        if len(reports) != 1:
            fail(f"period {period}: {len(reports)} departing summaries")
        elif departing >= 0:
            syn = gf.syndromes(frame.codewords(data[departing - 1], data[departing]))
            nonzero = int((~gf.syndrome_zero(syn, codes[departing])).sum())
            want = (int(nonzero != 0), 0 if pair_marked(departing) else nonzero)
            if reports[0][:2] != want:
                fail(f"period {period}: departing (nonzero, failed) {reports[0]}, expected {want}")
            if skipped_before == 0 and not pair_marked(departing):
                model_failed = int(expected["failed"][period])
                if model_failed != want[1]:
                    fail(f"period {period}: model counts {model_failed} failed codewords, data gives {want[1]}")

        # Summary of the pair whose slot is cleared for the new forming pair
        cleared = period - 7
        if len(reports) == 1 and cleared >= 0:
            syn = gf.syndromes(frame.codewords(data[cleared - 1], data[cleared]))
            want_cleared = int(bool((~gf.syndrome_zero(syn, codes[cleared])).any()))
            if len(reports[0]) < 3 or reports[0][2] != want_cleared:
                fail(f"period {period}: cleared pair {cleared} summary {reports[0][2:]}, expected {want_cleared}")

        # Net flips of the pass against the model
        # A miscorrection can be undone later in the same pass, so a bit may flip twice.
        counts = defaultdict(int)
        for slot, halfrow, mask in trace.flips.get(period, []):
            block = block_of_slot(period, slot)
            row, half = divmod(halfrow, 2)
            for bit in range(HALF):
                if mask >> bit & 1:
                    counts[(block, row, half * HALF + bit)] += 1
        made = {cell for cell, times in counts.items() if times % 2}
        repeated += sum(1 for times in counts.values() if times > 1)
        flips_total += sum(counts.values())
        if skipped_before == 0:
            compared += 1
            missing = sorted(model_flips[period] - made)
            extra = sorted(made - model_flips[period])
            if missing or extra:
                fail(f"period {period}: {len(missing)} model flips missing {missing[:MAX_REPORTED]}, "
                     f"{len(extra)} extra {extra[:MAX_REPORTED]}")
        # Apply the flips, a flip outside the block is itself a failure
        outside = sorted(cell for cell in made if cell[1] >= N or cell[2] >= N)
        if outside:
            fail(f"period {period}: {len(outside)} flips outside the block {outside[:MAX_REPORTED]}")
        for block, row, column in made:
            if row < N and column < N:
                data[block][row, column] ^= 1

        # Stored syndromes against the data plus the flips so far
        if trace.busy_at_dump.get(period, 1):
            fail(f"period {period}: pass still busy one cycle before the boundary")
        image = trace.store.get(period, {})
        for slot in range(PAIR_SLOTS):
            newer = pair_newer(period, slot)
            if newer == period or newer < 0:
                continue
            stored = image.get(slot)
            if stored is None or len(stored) != N:
                fail(f"period {period}: no store image of slot {slot}")
                continue
            want = pack(gf.syndromes(frame.codewords(data[newer - 1], data[newer])))
            wrong = np.nonzero(np.array(stored, dtype=np.int64) != want)[0]
            if wrong.size:
                fail(f"period {period}: pair {newer} (slot {slot}) has {wrong.size} wrong entries, "
                     f"first codewords {wrong[:MAX_REPORTED].tolist()}")

        skipped_before += trace.stats[period][3]

    for line in trace.errors:
        fail(line)

    # Pass statistics
    ends = [trace.stats[period][1] for period in trace.stats]
    freezes = [trace.stats[period][2] for period in trace.stats]
    skipped = sum(trace.stats[period][3] for period in trace.stats)
    tails = [trace.stats[period][1] - trace.stats[period][4] for period in trace.stats if trace.stats[period][4]]
    print(f"flips checked: {flips_total} bits over {count} passes, {compared} compared with the model, "
          f"{repeated} bits flipped more than once in a pass")
    print(f"longest pass: ends at cycle {max(ends)} of {PERIOD}, at most {max(tails, default=0)} cycles "
          f"after its last issue")
    print(f"freeze cycles: {sum(freezes)} in all, at most {max(freezes)} in one pass")
    print(f"skipped groups: {skipped}")
    for name, value in sorted(trace.coverage.items()):
        print(f"coverage {name}: {value}")
    if meta["require_no_skip"] and skipped:
        fail(f"{skipped} groups skipped where none may be")
    for name in meta["coverage"]:
        if trace.coverage.get(name, 0) == 0:
            fail(f"coverage point {name} never hit")

    print(f"{len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
