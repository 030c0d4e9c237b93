#!/usr/bin/env python3
# Decode pass margin report

import pathlib
import re
import sys

import numpy as np

# Issue stops at this cycle after the boundary, and the next boundary follows 450 cycles after it
ISSUE_DEADLINE = 406
PERIOD = 450

PASS_LINE = re.compile(r"decode pass (\d+): (\d+) cycles, last issue at cycle (\d+), "
                       r"(\d+) freeze cycles, (\d+) skipped groups$")
CHECK_LINE = re.compile(r"syndrome check: (\d+) boundaries, (\d+) pairs compared, (\d+) left for queued flips$")


def read_log(path):
    passes = []
    checks = None
    problems = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        line = line.strip()
        if line.startswith("decode pass"):
            match = PASS_LINE.search(line)
            if match is None:
                problems.append(f"{path}:{number}: pass line not understood: {line}")
                continue
            passes.append(tuple(int(value) for value in match.groups()[1:]))
        elif line.startswith("syndrome check:") and "boundaries" in line:
            match = CHECK_LINE.search(line)
            if match is None:
                problems.append(f"{path}:{number}: summary not understood: {line}")
                continue
            checks = tuple(int(value) for value in match.groups())
    return passes, checks, problems


def read_trace(path):
    """Pass records of the decode loop testbench, whose end is the last busy cycle."""
    passes = []
    problems = []
    ended = False
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        fields = line.split()
        if fields == ["END"]:
            ended = True
        if not fields or fields[0] != "P":
            continue
        if len(fields) != 7:
            problems.append(f"{path}:{number}: pass record not understood: {line}")
            continue
        _, _, last_busy, freeze, skipped, last_issue = (int(value) for value in fields[1:])
        if last_busy:
            passes.append((last_busy + 1, last_issue, freeze, skipped))
    if not ended:
        problems.append(f"{path}: trace ends before its END line")
    return passes, problems


def spread(name, values, unit):
    values = np.asarray(values)
    low, median, p90, p99, high = np.percentile(values, [0, 50, 90, 99, 100], method="lower")
    print(f"{name}: min {low}, median {median}, 90% {p90}, 99% {p99}, max {high} {unit}")


def histogram(name, values, width):
    # Start at the 5th percentile, so that the short passes after lock take one line
    values = np.asarray(values)
    first = int(np.percentile(values, 5, method="lower")) // width * width
    print(f"{name}, {width}-cycle bins:")
    below = int((values < first).sum())
    if below:
        print(f"  below {first:4d}: {below:5d}")
    for start in range(first, int(values.max()) + 1, width):
        count = int(((values >= start) & (values < start + width)).sum())
        print(f"  {start:4d} to {start + width - 1:4d}: {count:5d} {'#' * min(count, 60)}")


def main():
    folders = [pathlib.Path(argument) for argument in sys.argv[1:]]
    if not folders:
        print("usage: margin_report.py <test folder> ...")
        print("TEST FAILED")
        return 1

    # Gather the passes of every run
    failures = []
    passes = []
    for folder in folders:
        log = folder / "sim.log"
        trace = folder / "trace.txt"
        if not log.exists():
            failures.append(f"{log} is missing")
            continue
        found, checks, problems = read_log(log)
        if not found and trace.exists():
            found, problems = read_trace(trace)
            checks = ()
        failures += problems
        print(f"{folder.name}: {len(found)} passes", flush=True)
        if not found:
            failures.append(f"{log} reports no decode pass")
        if checks == ():
            print(f"{folder.name}: decode loop testbench, its checker compares the store")
        elif checks is None:
            failures.append(f"{log} has no syndrome check summary")
        else:
            print(f"{folder.name}: syndrome check over {checks[0]} boundaries, {checks[1]} pairs compared, "
                  f"{checks[2]} left for queued flips")
            if checks[1] == 0:
                failures.append(f"{log}: the syndrome check compared no pair")
        passes += found

    # Summarise the passes that issued at least one group
    if passes:
        busy = [entry for entry in passes if entry[1] > 0]
        lengths = [entry[0] for entry in busy]
        issues = [entry[1] for entry in busy]
        freezes = [entry[2] for entry in busy]
        skipped = sum(entry[3] for entry in passes)
        print(f"{len(busy)} passes that issued, period {PERIOD} cycles, issue deadline cycle {ISSUE_DEADLINE}")
        spread("pass length", lengths, "cycles")
        spread("last issue", issues, "cycles")
        spread("freeze cycles in a pass", freezes, "")
        histogram("pass length", lengths, 10)
        histogram("freeze cycles in a pass", freezes, 5)
        print(f"closest approach: last issue {ISSUE_DEADLINE - max(issues)} cycles before the deadline, "
              f"pass end {PERIOD - max(lengths)} cycles before the next boundary")
        print(f"skipped groups: {skipped}")
        if skipped:
            failures.append(f"{skipped} groups skipped")
        late = sum(1 for length in lengths if length >= PERIOD)
        if late:
            failures.append(f"{late} passes still busy at the next boundary")

    for text in failures:
        print(f"  FAIL {text}")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
