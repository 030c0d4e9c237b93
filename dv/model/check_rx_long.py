#!/usr/bin/env python3
# Long receive run check

import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model.trace import TraceError, parse_file  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
MIN_BLOCKS = 100

COUNTER_LINE = re.compile(r"loop counters: (\d+) groups skipped, (\d+) late passes$")
LANE_LINE = re.compile(r"lane changed (\d+) bits, (\d+) in all, (\d+) failed codewords, (\d+) bad blocks$")


def run_part(name, command):
    """Run one checker, echo its output and return whether it passed."""
    print(f"check_rx_long: running {name}", flush=True)
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    lines = [line.strip() for line in result.stdout.splitlines()]

    # Echo the part without its verdict line, so that only the last line of this check decides
    for line in result.stdout.splitlines():
        if line.strip() not in ("TEST PASSED", "TEST FAILED"):
            print(f"  {line}")
    passed = result.returncode == 0 and "TEST PASSED" in lines and "TEST FAILED" not in lines
    print(f"check_rx_long: {name} {'passed' if passed else 'failed'}", flush=True)
    return passed


def client_blocks(trace):
    """Client blocks delivered, each a list of (data, tuser), cut at tlast."""
    blocks = []
    current = []
    for record in trace.of_kind("X"):
        data, tuser, tlast = record.fields
        current.append((int(data, 16), tuser == "1"))
        if tlast == "1":
            blocks.append(current)
            current = []
    return blocks, len(current)


def residual_errors(trace):
    """Compare the delivered client words with those the transmitter accepted."""
    problems = []
    sent = [int(record.fields[0], 16) for record in trace.of_kind("A")]
    blocks, partial = client_blocks(trace)
    if not sent:
        return None, ["no client word accepted by the transmitter in the trace"]
    if not blocks:
        return None, ["no client block delivered in the trace"]
    where = {}
    for index, word in enumerate(sent):
        where.setdefault(word, []).append(index)

    # Skip the marked and flagged blocks of the start, then follow the sent words block by block
    figures = {"blocks": 0, "words": 0, "bits": 0, "flagged": 0, "flagged_bits": 0, "startup": 0}
    position = None
    for number, block in enumerate(blocks):
        flagged = any(tuser for _, tuser in block)
        if position is None:
            if flagged:
                figures["startup"] += 1
                continue
            found = where.get(block[0][0], [])
            if len(found) != 1:
                problems.append(f"block {number}: first client word found {len(found)} times among the sent words")
                return figures, problems
            position = found[0]
        if position + len(block) > len(sent):
            problems.append(f"block {number}: {len(block)} words from sent word {position} run past the "
                            f"{len(sent)} sent words")
            break
        bits = sum(bin(word ^ sent[position + index]).count("1") for index, (word, _) in enumerate(block))
        if flagged:
            figures["flagged"] += 1
            figures["flagged_bits"] += bits
            problems.append(f"block {number} is flagged after start-up, {bits} bits differ from the sent words")
        else:
            figures["blocks"] += 1
            figures["words"] += len(block)
            figures["bits"] += bits
            if bits:
                problems.append(f"block {number} is not flagged and {bits} bits differ from the sent words")
        position += len(block)
    if partial:
        print(f"check_rx_long: {partial} client words of an unfinished block at the end are not compared")
    return figures, problems


def read_counters(log):
    counters = None
    lane = None
    for line in log.read_text(errors="replace").splitlines():
        match = COUNTER_LINE.search(line)
        if match:
            counters = tuple(int(value) for value in match.groups())
        match = LANE_LINE.search(line)
        if match:
            lane = tuple(int(value) for value in match.groups())
    return counters, lane


def main():
    if len(sys.argv) != 2:
        print("usage: check_rx_long.py <directory holding trace.txt and sim.log>")
        print("TEST FAILED")
        return 2
    folder = pathlib.Path(sys.argv[1])
    failures = []

    # Check the output against the model and report the pass margin
    if not run_part("check_rx", [sys.executable, str(HERE / "check_rx.py"), str(folder)]):
        failures.append("check_rx failed")
    if not run_part("margin_report", [sys.executable, str(ROOT / "dv/unit/rx_decode/margin_report.py"), str(folder)]):
        failures.append("margin_report failed")

    # Read the loop counters that the test snapshot at its end
    log = folder / "sim.log"
    if not log.exists():
        failures.append(f"{log} is missing")
    else:
        counters, lane = read_counters(log)
        if counters is None:
            failures.append("sim.log has no loop counter line")
        else:
            print(f"check_rx_long: RX_CNT_SKIPPED {counters[0]}, RX_CNT_LATE_PASSES {counters[1]}")
            if counters[0]:
                failures.append(f"{counters[0]} groups skipped")
            if counters[1]:
                failures.append(f"{counters[1]} late passes")
        if lane is None:
            failures.append("sim.log has no lane figure line")
        else:
            print(f"check_rx_long: lane changed {lane[0]} bits of {lane[1]} line errors, "
                  f"RX_CNT_FAILED_CW {lane[2]}, RX_CNT_BAD_BLOCKS {lane[3]}")

    # Compare the delivered words with the sent ones
    try:
        figures, problems = residual_errors(parse_file(folder / "trace.txt"))
    except (OSError, TraceError) as error:
        figures, problems = None, [f"trace not read: {error}"]
    if figures is not None:
        print(f"check_rx_long: residual errors: {figures['bits']} bits in {figures['blocks']} unflagged blocks "
              f"({figures['words']} client words), {figures['flagged']} flagged blocks after start-up with "
              f"{figures['flagged_bits']} bits, {figures['startup']} marked or flagged blocks at start-up")
        if figures["blocks"] < MIN_BLOCKS:
            failures.append(f"{figures['blocks']} blocks compared, fewer than {MIN_BLOCKS}")
    failures += problems[:5]
    if len(problems) > 5:
        failures.append(f"{len(problems) - 5} more residual-error problems")

    for text in failures:
        print(f"  FAIL {text}")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
