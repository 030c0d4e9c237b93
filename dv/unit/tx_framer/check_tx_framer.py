#!/usr/bin/env python3
# Transmit framer trace checker

import collections
import pathlib
import sys

N = 480
W = 512
WORDS = 450
INFO_BITS = {0: 450, 1: 440}
CODE_NAME = {0: "T3", 1: "T4"}
OH_BITS = 256
ALIGN_WORD = 0x00004283E19A7FFF
COMMIT_LEAD = 16
SLOT_LEAD = 12
ENC_LATENCY = 4
FIFO_DEPTH = 512
SWITCH_MIN = 16
SWITCH_MAX = 1023
COUNT_MOD = 1 << 16
CRC_POLY = 0x3D65
CRC_INIT = 0xFFFF
REQ_CODE_NEXT, REQ_SWITCH_AT, REQ_INJECT = 1, 2, 3
MAX_REPORTS = 20


def crc16(fields):
    crc = CRC_INIT
    for index in range(48):
        feedback = ((crc >> 15) & 1) ^ ((fields >> index) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def frame_copy(count, code, next_code, countdown, prev_words):
    fields = count | code << 16 | next_code << 17 | countdown << 18 | prev_words << 28
    return fields | crc16(fields) << 48


def slot_count(code):
    return (N * INFO_BITS[code] - OH_BITS) // W


def slot_word(code, slot):
    row, col = divmod(OH_BITS + W * slot, INFO_BITS[code])
    return (N * row + col) // W


def parse(path):
    cycles = []
    lines = path.read_text().splitlines()
    header = lines[0].split()
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split()
        try:
            assert fields[0] in ("C", "R") and fields[8] == "S"
            entry = {
                "reset": fields[0] == "R",
                "cycle": int(fields[1]),
                "tvalid": int(fields[2]),
                "tready": int(fields[3]),
                "kind": int(fields[4]),
                "staged": int(fields[5]),
                "code_next": int(fields[6]),
                "value": int(fields[7], 16),
                "stat": [int(item) for item in fields[9:21]],
                "lanes": [],
                "data": None,
            }
            position = 21
            for _ in range(2):
                assert fields[position] == "L"
                meta = [int(item) for item in fields[position + 1:position + 7]]
                entry["lanes"].append(meta + [int(fields[position + 7], 16)])
                position += 8
            if position < len(fields):
                assert fields[position] == "D"
                entry["data"] = int(fields[position + 1], 16)
                position += 2
            assert position == len(fields)
        except (AssertionError, IndexError, ValueError):
            raise SystemExit(f"TEST FAILED: cannot parse trace line {number}: {line[:80]}")
        cycles.append(entry)
    return header, cycles


class Frame:
    def __init__(self, number, code, next_code, countdown, flip):
        self.number = number
        self.code = code
        self.next_code = next_code
        self.countdown = countdown
        self.flip = flip
        self.slots = [None] * slot_count(code)
        self.ended = False
        self.data_slots = 0


def check_epoch(cycles, report, seen):
    # Register and slot model, one edge at a time
    pending = False
    target = 0
    new_code = 0
    code = 0
    frame_count = 0
    next_frame = 0
    switch_at = 0
    inject = (False, 0, 0)
    fifo = collections.deque()
    frames = []
    decisions = {}

    for entry in cycles:
        cycle = entry["cycle"]
        commit = cycle % WORDS == 0

        # Compare the registered outputs
        tready = cycle >= 1 and len(fifo) < FIFO_DEPTH
        if entry["tready"] != tready:
            report(cycle, f"tready {entry['tready']}, expected {int(tready)}")
        if not tready:
            seen["tready low"] += 1
        switch_due = pending and next_frame % COUNT_MOD == target
        expected_stat = {
            "pending": int(pending),
            "inject_armed": int(inject[0]),
            "switch_at": switch_at,
            "code": code,
            "next_code": new_code if pending else code,
            "frames_to_go": (target - frame_count) % COUNT_MOD if pending else 0,
            "frame_count": frame_count,
            "commit": int(commit),
            "switched": int(commit and switch_due),
        }
        stat = dict(zip(["pending", "pending_after", "inject_armed", "switch_at", "code",
                         "next_code", "frames_to_go", "frame_count", "commit", "switched",
                         "refused", "accepted"], entry["stat"]))
        for name, value in expected_stat.items():
            if stat[name] != value:
                report(cycle, f"stat {name} {stat[name]}, expected {value}")

        # Decide a slot
        if cycle in decisions:
            frame, slot = decisions.pop(cycle)
            if fifo and not frame.ended:
                frame.slots[slot] = fifo.popleft()
                frame.data_slots += 1
            else:
                frame.slots[slot] = 0
                frame.ended = True

        # Commit a frame
        if commit:
            number = next_frame
            if number == 0:
                code = entry["staged"]
            elif switch_due:
                code = new_code
                pending = False
                seen["switch frame"] += 1
            if pending:
                frame = Frame(number, code, new_code, (target - number) % COUNT_MOD, inject)
            else:
                frame = Frame(number, code, code, 0, inject)
            frames.append(frame)
            inject = (False, inject[1], inject[2])
            frame_count = number % COUNT_MOD
            next_frame = number + 1
            for slot in range(len(frame.slots)):
                decisions[cycle + COMMIT_LEAD - SLOT_LEAD + slot_word(code, slot)] = (frame, slot)

        if stat["pending_after"] != int(pending):
            report(cycle, f"pending_after {stat['pending_after']}, expected {int(pending)}")

        # Judge a register write, ordered after the commit
        refused = False
        value = entry["value"]
        if entry["kind"] == REQ_SWITCH_AT:
            wanted = value % COUNT_MOD
            distance = (wanted - next_frame) % COUNT_MOD
            if not pending and SWITCH_MIN <= distance <= SWITCH_MAX:
                pending = True
                target = wanted
                switch_at = wanted
                new_code = entry["code_next"]
                seen["switch accepted"] += 1
            else:
                refused = True
        elif entry["kind"] == REQ_INJECT:
            row, col, arm = value & 0x1FF, (value >> 9) & 0x1FF, value >> 31
            if row < N and col < N:
                inject = (bool(arm), row, col)
            else:
                refused = True
        if refused:
            seen["refused"] += 1
        if stat["refused"] != int(refused):
            report(cycle, f"refused {stat['refused']}, expected {int(refused)}")

        # Take the client word
        if entry["tvalid"] and entry["tready"]:
            fifo.append(entry["data"])

    # Expected rows, frame by frame
    expected = {}
    last_cycle = cycles[-1]["cycle"]
    checked_frames = []
    for frame in frames:
        if any(slot is None for slot in frame.slots):
            continue
        prev_words = frames[frame.number - 1].data_slots if frame.number > 0 else 0
        copy = frame_copy(frame.number % COUNT_MOD, frame.code, frame.next_code,
                          frame.countdown, prev_words)
        info = ALIGN_WORD | copy << 64 | copy << 128 | copy << 192
        for slot, word in enumerate(frame.slots):
            info |= word << (OH_BITS + W * slot)
        bits = INFO_BITS[frame.code]
        start = frame.number * WORDS + COMMIT_LEAD - ENC_LATENCY
        for row in range(N):
            cycle = start + (N * row) // W
            if cycle > last_cycle:
                break
            flip = frame.flip[0] and frame.flip[1] == row
            content = (info >> (bits * row)) & ((1 << bits) - 1)
            expected.setdefault(cycle, []).append((row, frame.code, flip, frame.flip[2], content))
        else:
            checked_frames.append(frame)

    first_frame_cycle = COMMIT_LEAD - ENC_LATENCY
    for entry in cycles:
        cycle = entry["cycle"]
        if cycle not in expected and cycle >= first_frame_cycle:
            continue
        rows = expected.get(cycle, [])
        for lane, meta in enumerate(entry["lanes"]):
            valid, first, row, row_code, flip, flip_col, content = meta
            if lane >= len(rows):
                if valid:
                    report(cycle, f"lane {lane} valid without a row")
                continue
            want_row, want_code, want_flip, want_col, want_bits = rows[lane]
            if not valid:
                report(cycle, f"lane {lane} not valid, expected row {want_row}")
                continue
            got = (row, first, row_code, flip)
            want = (want_row, int(want_row == 0), want_code, int(want_flip))
            if got != want:
                report(cycle, f"lane {lane} row/first/code/flip {got}, expected {want}")
            if want_flip:
                seen[f"flip lane {lane}"] += 1
                if flip_col != want_col:
                    report(cycle, f"lane {lane} flip_col {flip_col}, expected {want_col}")
            if content != want_bits:
                diff = content ^ want_bits
                report(cycle, f"lane {lane} row {want_row} bits differ, first at column "
                       f"{(diff & -diff).bit_length() - 1}")

    return checked_frames


def check_reset(entry, report):
    # Every port and status field reads its reset value, commit aside
    if entry["tready"] or any(lane[0] for lane in entry["lanes"]):
        report(entry["cycle"], "tready or a row lane active in reset")
    status = entry["stat"][:8] + entry["stat"][9:11]
    if any(status):
        report(entry["cycle"], f"status not at reset value in reset: {entry['stat']}")


def main():
    out = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else pathlib.Path(".")
    trace = out / "trace.txt"
    if not trace.exists():
        print(f"TEST FAILED: {trace} is missing")
        return 1
    header, cycles = parse(trace)
    options = dict(zip(header[0::2], (int(item) for item in header[1::2])))
    print(f"checking {len(cycles)} cycles ({' '.join(header)})", flush=True)

    errors = []

    def report(cycle, text):
        errors.append(f"cycle {cycle}: {text}")
        if len(errors) <= MAX_REPORTS:
            print("  mismatch at " + errors[-1], flush=True)

    # Split the trace at every reset and check each run on its own
    seen = collections.Counter()
    checked_frames = []
    epoch = []
    for entry in cycles + [None]:
        if entry is not None and not entry["reset"]:
            if entry["cycle"] != len(epoch):
                report(entry["cycle"], f"trace out of order, expected cycle {len(epoch)}")
                break
            epoch.append(entry)
            continue
        if epoch:
            print(f"run {seen['runs']}: {len(epoch)} cycles", flush=True)
            seen["runs"] += 1
            checked_frames += check_epoch(epoch, report, seen)
            epoch = []
        if entry is not None:
            seen["reset cycles"] += 1
            check_reset(entry, report)

    for frame in checked_frames:
        full = len(frame.slots)
        if 0 < frame.data_slots < full:
            seen["partial frame"] += 1
        seen["frames " + CODE_NAME[frame.code]] += 1
        print(f"frame {frame.number} {CODE_NAME[frame.code]}: {frame.data_slots} of {full} "
              f"slots carry data, next_code {frame.next_code}, countdown {frame.countdown}",
              flush=True)

    # Make sure the scenario reached what it is meant to test
    if options.get("reset_length"):
        needed = ["reset cycles", "switch accepted", "refused", "flip lane 0", "partial frame",
                  "frames T3", "frames T4"]
    else:
        needed = ["tready low", "switch frame", "switch accepted", "refused", "flip lane 0",
                  "flip lane 1", "partial frame", "frames T3", "frames T4"]
    for name in needed:
        print(f"coverage {name}: {seen[name]}")
        if seen[name] == 0:
            errors.append(f"scenario never reached: {name}")
            print(f"  not reached: {name}")

    if errors:
        print(f"TEST FAILED: {len(errors)} mismatches")
        return 1
    print(f"{len(checked_frames)} frames checked row by row")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
