#!/usr/bin/env python3
# Decode pass margin report

import pathlib
import re
import sys

import numpy as np

# The next boundary follows 450 cycles after a boundary, and a pass must be empty one cycle earlier
PERIOD = 450
# The deframer needs the pair summaries within this many cycles of the boundary
SUMMARY_LIMIT = 10

PASS_LINE = re.compile(r"decode pass (\d+): ends at cycle (\d+), last issue at cycle (\d+), "
                       r"(\d+) hold cycles, (\d+) extra cycles, (\d+) skipped groups, (\d+) late$")
CHECK_LINE = re.compile(r"syndrome check: (\d+) boundaries, (\d+) pairs compared, (\d+) left for queued flips$")
SUMMARY_LINE = re.compile(r"pair summaries: at most (\d+) cycles after the boundary$")
LATE_LINE = re.compile(r"late passes: (\d+) reported, (\d+) boundaries with groups in flight$")

# Fields of a pass record of the decode loop testbench, after the period
TRACE_FIELDS = 10


def read_log(path):
    """Pass lines of the store check bound into the receive core."""
    passes = []
    checks = None
    delay = None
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
        elif line.startswith("late passes:"):
            match = LATE_LINE.search(line)
            if match is None:
                problems.append(f"{path}:{number}: late pass count not understood: {line}")
            elif int(match.group(2)):
                problems.append(f"{path}: {match.group(2)} boundaries with groups of a late pass in flight")
        elif line.startswith("pair summaries:"):
            match = SUMMARY_LINE.search(line)
            if match is None:
                problems.append(f"{path}:{number}: summary timing not understood: {line}")
                continue
            delay = int(match.group(1))
    return passes, checks, delay, problems


def read_trace(path):
    """Pass records of the decode loop testbench."""
    passes = []
    delay = 0
    problems = []
    ended = False
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        fields = line.split()
        if fields == ["END"]:
            ended = True
        if not fields or fields[0] != "P":
            continue
        if len(fields) != TRACE_FIELDS + 2:
            problems.append(f"{path}:{number}: pass record not understood: {line}")
            continue
        end, last_issue, hold, extra, skipped, late, summary, _, _, _ = (int(value) for value in fields[2:])
        delay = max(delay, summary)
        if end:
            passes.append((end, last_issue, hold, extra, skipped, late))
        elif skipped or late:
            passes.append((0, 0, hold, extra, skipped, late))
    if not ended:
        problems.append(f"{path}: trace ends before its END line")
    return passes, delay, problems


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
    delays = []
    for folder in folders:
        log = folder / "sim.log"
        trace = folder / "trace.txt"
        if not log.exists():
            failures.append(f"{log} is missing")
            continue
        found, checks, delay, problems = read_log(log)
        if not found and trace.exists():
            found, delay, problems = read_trace(trace)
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
        if delay is None:
            failures.append(f"{log} has no pair summary timing")
        else:
            delays.append(delay)
        passes += found

    # Summarise the passes that issued at least one group
    busy = [entry for entry in passes if entry[1] > 0]
    if busy:
        ends = [entry[0] for entry in busy]
        issues = [entry[1] for entry in busy]
        holds = [entry[2] for entry in busy]
        extras = [entry[3] for entry in busy]
        skipped = sum(entry[4] for entry in passes)
        late = sum(entry[5] for entry in passes)
        print(f"{len(busy)} passes that issued, period {PERIOD} cycles")
        spread("pass end", ends, "cycles")
        spread("last issue", issues, "cycles")
        spread("router hold cycles in a pass", holds, "")
        spread("router extra cycles in a pass", extras, "")
        histogram("pass end", ends, 10)
        histogram("router extra cycles in a pass", extras, 2)
        print(f"closest approach: pass end {PERIOD - 1 - max(ends)} cycles before the last edge of the period")
        print(f"skipped groups: {skipped}, late passes: {late}")
        if skipped:
            failures.append(f"{skipped} groups skipped")
        if late:
            failures.append(f"{late} late passes")
        overrun = sum(1 for end in ends if end >= PERIOD - 1)
        if overrun:
            failures.append(f"{overrun} passes still in flight at the next boundary")
    elif passes or not failures:
        failures.append("no pass issued a group")
    if delays:
        print(f"pair summaries at most {max(delays)} cycles after the boundary, limit {SUMMARY_LIMIT}")
        if max(delays) > SUMMARY_LIMIT:
            failures.append(f"pair summary {max(delays)} cycles after the boundary")

    for text in failures:
        print(f"  FAIL {text}")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
