#!/usr/bin/env python3
# Correction router trace checker

import pathlib
import sys
from collections import Counter

from router_ref import FLIP_BANKS, NDEC, STORE_BANKS, expected, flip_bank, read_stimulus

MAX_REPORTED = 10
SYN_BITS = 40


class Trace:
    def __init__(self, path):
        self.stimulus = None
        self.k = None
        self.mark = None
        self.issued = {}
        self.groups = []
        self.writebacks = []
        self.stats = {}
        self.errors = []
        self.complete = False
        current = {"updates": [], "flips": [], "extra": 0, "cycles": set()}
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "stimulus":
                self.stimulus = fields[1]
            elif kind == "K":
                self.k = (int(fields[1]), int(fields[2]))
            elif kind == "mark":
                self.mark = int(fields[1])
            elif kind == "I":
                self.issued[int(fields[1])] = int(fields[2])
            elif kind == "U":
                cycle, bank, port, slot, row = (int(value) for value in fields[1:6])
                current["updates"].append((cycle, bank, port, slot, row, int(fields[6], 16)))
                current["cycles"].add(cycle)
            elif kind == "F":
                cycle, bank, port, block, halfrow, byte = (int(value) for value in fields[1:7])
                current["flips"].append((cycle, bank, port, block, halfrow, byte, int(fields[7], 16)))
                current["cycles"].add(cycle)
            elif kind == "X":
                current["extra"] += 1
            elif kind == "R":
                current["retire"] = int(fields[1])
                self.groups.append(current)
                current = {"updates": [], "flips": [], "extra": 0, "cycles": set()}
            elif kind == "W":
                cycle, slot, group = (int(value) for value in fields[1:4])
                lanes = int(fields[4], 16)
                value = int(fields[6], 16)
                values = tuple(value >> (SYN_BITS * lane) & ((1 << SYN_BITS) - 1) if lanes >> lane & 1 else 0
                               for lane in range(NDEC))
                self.writebacks.append((cycle, (slot, group, lanes, int(fields[5], 16), values)))
            elif kind == "S":
                self.stats[fields[1]] = int(fields[2])
            elif kind == "E":
                self.errors.append(line)
            elif kind == "END":
                self.complete = True
            else:
                raise ValueError(f"line {number} not understood: {line}")
        self.trailing = current


def main():
    out = pathlib.Path(sys.argv[1])
    failures = []

    def fail(message):
        failures.append(message)
        if len(failures) <= MAX_REPORTED:
            print("FAIL " + message)

    trace = Trace(out / "trace.txt")
    if not trace.complete:
        fail("trace has no END line")
    if trace.stimulus is None or trace.k is None or trace.mark is None:
        fail("trace header is incomplete")
        print("TEST FAILED")
        return 1
    for line in trace.errors:
        fail("testbench: " + line)
    groups = read_stimulus(out / trace.stimulus)
    print(f"checking {len(groups)} groups with {trace.k[0]} store and {trace.k[1]} window ports")

    if len(trace.groups) != len(groups):
        fail(f"{len(trace.groups)} groups retired, {len(groups)} sent")
    if trace.trailing["updates"] or trace.trailing["flips"]:
        fail("writes after the last retire")

    # Compare the writes of every group with the reference
    expected_writebacks = []
    totals = Counter()
    steps_seen = Counter()
    for index, (group, seen) in enumerate(zip(groups, trace.groups)):
        want = expected(group, *trace.k)
        updates = Counter((bank, slot, row, value) for _, bank, _, slot, row, value in seen["updates"])
        flips = Counter((bank, block, halfrow, byte, mask) for _, bank, _, block, halfrow, byte, mask in seen["flips"])
        if updates != want.updates:
            fail(f"group {index}: updates differ, missing {sorted((want.updates - updates).elements())}, "
                 f"unexpected {sorted((updates - want.updates).elements())}")
        if flips != want.flips:
            fail(f"group {index}: flips differ, missing {sorted((want.flips - flips).elements())}, "
                 f"unexpected {sorted((flips - want.flips).elements())}")
        for _, bank, _, block, halfrow, _, _ in seen["flips"]:
            if flip_bank(block, halfrow) != bank:
                fail(f"group {index}: flip of half-row {halfrow} in block {block} on bank {bank}")
        ports = Counter((cycle, "U", bank, port) for cycle, bank, port, *_ in seen["updates"])
        ports.update((cycle, "F", bank, port) for cycle, bank, port, *_ in seen["flips"])
        if any(count > 1 for count in ports.values()):
            fail(f"group {index}: one port written twice in a cycle")
        if any(not 0 <= bank < STORE_BANKS for _, bank, *_ in seen["updates"]) or \
                any(not 0 <= bank < FLIP_BANKS for _, bank, *_ in seen["flips"]):
            fail(f"group {index}: bank out of range")
        if seen["extra"] != want.steps - 1:
            fail(f"group {index}: {seen['extra']} extra cycles, {want.steps - 1} needed")
        if seen["cycles"] and max(seen["cycles"]) != seen["retire"]:
            fail(f"group {index}: writes end in cycle {max(seen['cycles'])}, retire in {seen['retire']}")
        if index in trace.issued and seen["retire"] <= trace.issued[index]:
            fail(f"group {index}: retired in cycle {seen['retire']}, sent in {trace.issued[index]}")
        if want.writeback is not None:
            expected_writebacks.append((index, want.writeback))
        totals["updates"] += sum(want.updates.values())
        totals["flips"] += sum(want.flips.values())
        steps_seen[want.steps] += 1

    # Write-backs leave in group order, no later than the group retires
    if len(trace.writebacks) != len(expected_writebacks):
        fail(f"{len(trace.writebacks)} write-backs, {len(expected_writebacks)} expected")
    for (cycle, seen), (index, want) in zip(trace.writebacks, expected_writebacks):
        if seen != want:
            fail(f"group {index}: write-back {seen}, expected {want}")
        if index < len(trace.groups) and cycle > trace.groups[index]["retire"]:
            fail(f"group {index}: write-back in cycle {cycle} after the retire")
        if index in trace.issued and cycle <= trace.issued[index]:
            fail(f"group {index}: write-back in cycle {cycle}, sent in {trace.issued[index]}")

    print(f"{totals['updates']} updates, {totals['flips']} flips, {len(expected_writebacks)} write-backs")
    print("groups by router cycles: " + ", ".join(f"{steps}: {count}" for steps, count in sorted(steps_seen.items())))
    print("testbench: " + ", ".join(f"{key} {value}" for key, value in trace.stats.items()))
    if failures:
        print(f"{len(failures)} failures")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
