#!/usr/bin/env python3
# Receive framer unit test

import importlib.util
import pathlib
import subprocess
import sys

import numpy as np

import rx_framer_ref as ref

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
BUILD = ROOT / "build" / "rx_framer"
TOP = "tb_plm_rx_framer"
GAP_RATE = 0.15


def runner_flags():
    # Build with the same Verilator options as the test runner
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.VERILATOR_FLAGS


def build():
    obj = BUILD / "obj"
    cmd = ["verilator", *runner_flags(), "-f", str(HERE / "rx_framer.f"), "--top-module", TOP,
           "-Mdir", str(obj), "-o", "sim", "+incdir+" + str(ROOT / "rtl" / "common")]
    print("building the testbench", flush=True)
    with open(BUILD / "build.log", "w") as log:
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print("build failed, see build/rx_framer/build.log")
        return None
    return obj / "sim"


class Scenario:
    def __init__(self, name, seed, offset, gaps=True):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.stream = ref.Stream(self.rng, offset)
        self.gaps = gaps
        self.error_rate = 0.0
        self.edits = []
        self.intent = []

    def frame(self, count, code=ref.T3, **options):
        self.stream.add(ref.build_frame(self.rng, count, code, **options))
        return self.stream.starts[-1]

    def frames(self, first_count, number, code=ref.T3, **options):
        return [self.frame(first_count + index, code, **options) for index in range(number)]

    def expect(self, description, check):
        self.intent.append((description, check))

    def finish(self):
        bits = self.stream.bits()
        # Apply edits from the end so earlier positions stay valid
        for kind, position, count in sorted(self.edits, key=lambda edit: -edit[1]):
            if kind == "drop":
                bits = ref.drop_bits(bits, position, count)
            else:
                bits = ref.insert_bits(self.rng, bits, position, count)
        errors = 0
        if self.error_rate:
            bits, errors = ref.add_errors(self.rng, bits, self.error_rate)
        bits, words = ref.to_words(self.rng, bits)
        return bits, words, errors


def write_stimulus(scenario, words, path):
    # Reset, then words with random idle cycles between them
    lines = ["R", "R", "R", "I", "I"]
    word_lines = []
    for word in words:
        while scenario.gaps and scenario.rng.random() < GAP_RATE:
            lines.append("I")
        word_lines.append(len(lines))
        lines.append(f"V {word:0128x}")
    lines.extend(["I"] * 4)
    path.write_text("\n".join(lines) + "\n")
    return word_lines


def parse_trace(path):
    trace = {kind: [] for kind in "BWFLSDCREP"}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0] not in trace:
            raise ValueError(f"unparsed trace line {number}: {line!r}")
        kind = fields[0]
        if kind == "W":
            trace[kind].append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
        else:
            trace[kind].append(tuple(int(field) for field in fields[1:]))
    if not trace["B"] or not trace["E"]:
        raise ValueError("trace is incomplete")
    return trace


def compare(name, expected, actual, problems, show):
    if expected == actual:
        return
    problems.append(f"{name}: expected {len(expected)} entries, got {len(actual)}")
    for index, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            problems.append(f"{name}: first difference at entry {index}: "
                            f"expected {show(want)}, got {show(got)}")
            break


def check(scenario, bits, words, word_lines, trace):
    problems = []
    begin = trace["B"][0][0]
    edge_of = [begin + 1 + line for line in word_lines]
    count = len(words)
    blocks, events, states = ref.reference(bits, count)
    last_source = count - 1 - ref.LATENCY_WORDS

    # Aligned words and block facts
    want_words = []
    want_infos = []
    for source, index, value, block in ref.expected_words(blocks, bits):
        if source > last_source:
            continue
        edge = edge_of[source + ref.LATENCY_WORDS] + 1
        want_words.append((edge, index, value))
        if index == 0:
            want_infos.append((edge, block["count"], block["code"], block["marked"],
                               block["disagree"]))
    compare("aligned words", want_words, trace["W"], problems,
            lambda entry: f"edge {entry[0]} index {entry[1]} data {entry[2] & 0xFFFF:04x}...")
    compare("block info", want_infos, trace["F"], problems, str)
    want_paces = [(edge_of[word + ref.LATENCY_WORDS] + 1,) for kind, word in events
                  if kind == "pace" and word <= last_source]
    compare("pace steps", want_paces, trace["P"], problems, str)

    # Event pulses
    decide = {"lock": 6, "loss": 6, "slip": 6, "disagree": 7}
    want_lock = [(edge_of[word + decide[kind]] + 1, int(kind == "lock"))
                 for kind, word in events if kind in ("lock", "loss")]
    want_slip = [(edge_of[word + decide[kind]] + 1,) for kind, word in events if kind == "slip"]
    want_disagree = [(edge_of[word + decide[kind]] + 1,) for kind, word in events
                     if kind == "disagree"]
    compare("lock changes", want_lock, trace["L"], problems, str)
    compare("slips", want_slip, trace["S"], problems, str)
    compare("disagreements", want_disagree, trace["D"], problems, str)

    # Code and switch status after each block
    want_states = []
    current = (ref.T3, 0)
    for word, code, switch_seen in states:
        if (code, int(switch_seen)) != current:
            current = (code, int(switch_seen))
            want_states.append((edge_of[word + 7] + 1, code, int(switch_seen)))
    compare("code status", want_states, trace["C"], problems, str)

    # Scenario intent, independent of the reference
    for description, rule in scenario.intent:
        if not rule(blocks, events):
            problems.append(f"intent not met: {description}")
    return problems, blocks, events


def first_lock_start(blocks):
    return blocks[0]["start"] if blocks else None


def kinds(events, kind):
    return [word for name, word in events if name == kind]


def late_word_slips(offset, shifts):
    # A dropped bit moves the frame one bit earlier, an inserted one later
    late = 0
    for number, shift in enumerate(shifts):
        before = offset - sum(shifts[:number])
        after = before - shift
        if after // ref.WORD > before // ref.WORD:
            late += 1
    return late


def scenarios():
    found = []

    # Lock at the third frame at any offset, including a count wrap
    for seed, offset, code in [(11, 137, ref.T3), (12, 0, ref.T4), (13, 511, ref.T3),
                               (14, 300, ref.T4)]:
        scenario = Scenario(f"lock_offset_{offset}", seed, offset + ref.WORD * (seed % 3))
        starts = scenario.frames(65533, 7, code)
        scenario.expect("lock at the third frame",
                        lambda blocks, events, starts=starts: first_lock_start(blocks) == starts[2])
        scenario.expect("every later frame is a block",
                        lambda blocks, events, starts=starts:
                        [block["start"] for block in blocks] == starts[2:len(blocks) + 2])
        scenario.expect("frame count wraps",
                        lambda blocks, events: [b["count"] for b in blocks[:3]] == [65535, 0, 1])
        found.append(scenario)

    # A payload full of alignment words
    for seed, offset in [(21, 100), (22, 300), (23, 7)]:
        scenario = Scenario(f"client_aligns_{offset}", seed, offset)
        starts = scenario.frames(40, 6, ref.T4, payload="align")
        scenario.expect("lock at the third frame",
                        lambda blocks, events, starts=starts: first_lock_start(blocks) == starts[2])
        found.append(scenario)

    # Line errors at 3e-3
    for seed in (31, 32):
        scenario = Scenario(f"line_errors_{seed}", seed, int(np.random.default_rng(seed).integers(0, 512)))
        starts = scenario.frames(1000, 14, ref.T3)
        scenario.error_rate = 3e-3
        scenario.expect("locks on a true frame and keeps it",
                        lambda blocks, events, starts=starts:
                        bool(blocks) and all(block["start"] in starts for block in blocks)
                        and kinds(events, "loss") == [] and kinds(events, "slip") == [])
        found.append(scenario)

    # Bad frames, loss and relock
    scenario = Scenario("loss_relock", 41, 213)
    rng = scenario.rng
    starts = []
    for index in range(18):
        count = 7 + index
        if index in (4, 5, 6, 9, 10, 11, 12):
            frame = ref.build_frame(rng, count, ref.T3)
            if index in (5, 10):
                copy = ref.make_copy(count, ref.T3)
                frame = ref.build_frame(rng, count, ref.T3,
                                        copies=[ref.broken_copy(rng, copy)] * 3)
            else:
                frame[rng.choice(ref.AW_BITS, 10, replace=False)] ^= 1
            scenario.stream.add(frame)
            starts.append(scenario.stream.starts[-1])
        else:
            starts.append(scenario.frame(count))
    scenario.expect("lock at frame 2, loss at frame 12, relock at frame 15",
                    lambda blocks, events, starts=starts:
                    [block["start"] for block in blocks if block["marked"]] == [starts[2], starts[15]]
                    and kinds(events, "loss") == [starts[12] // ref.WORD]
                    and len(kinds(events, "pace")) == ref.TAIL_STEPS)
    found.append(scenario)

    # Alignment words at the mismatch limit and just past it
    scenario = Scenario("align_threshold", 43, 481)
    rng = scenario.rng
    starts = []
    for index in range(8):
        frame = ref.build_frame(rng, 2000 + index, ref.T3)
        flips = 7 if index == 4 else ref.AW_MAX_ERRORS
        frame[rng.choice(ref.AW_BITS, flips, replace=False)] ^= 1
        scenario.stream.add(frame)
        starts.append(scenario.stream.starts[-1])
    scenario.expect("lock at frame 2 with six mismatches, frame 4 bad",
                    lambda blocks, events, starts=starts:
                    first_lock_start(blocks) == starts[2] and len(blocks) >= 4
                    and blocks[2]["start"] == starts[4] and blocks[2]["count"] == 2004)
    found.append(scenario)

    # Loss after the line moves far, then a fresh hunt
    scenario = Scenario("loss_by_shift", 42, 390)
    starts = scenario.frames(60000, 14, ref.T4)
    scenario.edits.append(("drop", starts[4] + 7000, 100))
    scenario.expect("loss at frame 8 and relock at frame 11 after three new frames",
                    lambda blocks, events, starts=starts:
                    [block["start"] for block in blocks if block["marked"]]
                    == [starts[2], starts[11] - 100]
                    and kinds(events, "loss") == [(starts[8] // ref.WORD)])
    found.append(scenario)

    # Slips by single bits and by the full range, inside a word and across words
    for seed, offset, shifts in [(51, 200, [1, -1, 8, -8]), (52, 0, [1, -1, 8, -8]),
                                 (53, 505, [-1, 1, -8, 8])]:
        scenario = Scenario(f"slip_offset_{offset}", seed, offset)
        starts = scenario.frames(300, 14, ref.T3)
        slipped = []
        for number, shift in enumerate(shifts):
            frame = 4 + 2 * number
            position = starts[frame] + 5000
            scenario.edits.append(("drop" if shift > 0 else "insert", position, abs(shift)))
            slipped.append(frame + 1)
        scenario.expect("a slip at each edited frame and no loss",
                        lambda blocks, events, starts=starts, slipped=slipped:
                        len(kinds(events, "slip")) == len(slipped)
                        and kinds(events, "loss") == []
                        and first_lock_start(blocks) == starts[2])
        scenario.expect("one pace step for each slip to a later line word",
                        lambda blocks, events, offset=offset, shifts=shifts:
                        len(kinds(events, "pace")) == late_word_slips(offset, shifts))
        found.append(scenario)

    # A copy that passes its CRC by accident
    scenario = Scenario("accidental_crc", 61, 77)
    rng = scenario.rng
    starts = [scenario.frame(100)]
    wrong = ref.make_copy(101 ^ 1, ref.T3)
    right = ref.make_copy(101, ref.T3)
    starts.append(scenario.frame(101, copies=[ref.broken_copy(rng, right)] * 2 + [wrong]))
    starts += scenario.frames(102, 5, ref.T3)
    single = ref.make_copy(107, ref.T4)
    starts.append(scenario.frame(107, copies=[single, ref.broken_copy(rng, single),
                                              ref.broken_copy(rng, single)]))
    starts += scenario.frames(108, 3, ref.T3)
    scenario.expect("no lock before frame 4",
                    lambda blocks, events, starts=starts: first_lock_start(blocks) == starts[4])
    scenario.expect("a single disagreeing copy is ignored",
                    lambda blocks, events: all(block["code"] == ref.T3 for block in blocks)
                    and kinds(events, "disagree") == [])
    found.append(scenario)

    # Fake frames in the payload that pass twice only
    scenario = Scenario("fake_run_of_two", 62, 333)
    rng = scenario.rng
    starts = []
    for index in range(8):
        frame = ref.build_frame(rng, 900 + index, ref.T3)
        if index in (1, 2):
            fake = ref.make_copy(5 + index, ref.T3)
            overhead = np.concatenate([ref.int_to_bits(ref.ALIGN_WORD, 64)]
                                      + [ref.int_to_bits(fake, 64)] * 3)
            frame[20000:20000 + len(overhead)] = overhead
        scenario.stream.add(frame)
        starts.append(scenario.stream.starts[-1])
    scenario.expect("lock on the true frames at frame 2",
                    lambda blocks, events, starts=starts: first_lock_start(blocks) == starts[2])
    found.append(scenario)

    # Copies that override the schedule, and an announced switch
    scenario = Scenario("code_override", 71, 45)
    rng = scenario.rng
    starts = scenario.frames(500, 4, ref.T3)
    both = ref.make_copy(504, ref.T4)
    starts.append(scenario.frame(504, copies=[both, both, ref.broken_copy(rng, both)]))
    starts.append(scenario.frame(505, ref.T4))
    lone = ref.make_copy(506, ref.T3)
    starts.append(scenario.frame(506, ref.T4, copies=[ref.broken_copy(rng, lone), lone,
                                                     ref.broken_copy(rng, lone)]))
    starts.append(scenario.frame(507, ref.T4))
    for index, countdown in enumerate((3, 2, 1)):
        starts.append(scenario.frame(508 + index, ref.T4, next_code=ref.T3, countdown=countdown))
    starts += scenario.frames(511, 4, ref.T3)
    codes = [ref.T3] * 2 + [ref.T4] * 7 + [ref.T3] * 4
    scenario.expect("copies win once, the lone copy is ignored, the switch lands at frame 11",
                    lambda blocks, events, starts=starts, codes=codes:
                    [block["code"] for block in blocks] == codes[:len(blocks)]
                    and [block["disagree"] for block in blocks][:3] == [0, 0, 1]
                    and len(kinds(events, "disagree")) == 1
                    and [block["switch_seen"] for block in blocks][6:10]
                    == [True, True, True, False])
    found.append(scenario)

    # A long run without gaps
    scenario = Scenario("no_gaps", 81, 260, gaps=False)
    starts = scenario.frames(20, 6, ref.T4)
    scenario.expect("lock at the third frame",
                    lambda blocks, events, starts=starts: first_lock_start(blocks) == starts[2])
    found.append(scenario)
    return found


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    sim = build()
    if sim is None:
        print("TEST FAILED")
        return 1
    failures = 0
    for scenario in scenarios():
        folder = BUILD / scenario.name
        folder.mkdir(exist_ok=True)
        bits, words, errors = scenario.finish()
        word_lines = write_stimulus(scenario, words, folder / "stim.txt")
        cmd = [str(sim), "+verilator+rand+reset+2", "+verilator+seed+7",
               "+stim=" + str(folder / "stim.txt"), "+trace=" + str(folder / "trace.txt")]
        with open(folder / "sim.log", "w") as log:
            result = subprocess.run(cmd, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=1200)
        text = (folder / "sim.log").read_text(errors="replace")
        problems = []
        if result.returncode != 0 or "TRACE DONE" not in text or "%Error" in text:
            problems.append(f"simulation failed, see {folder.relative_to(ROOT)}/sim.log")
        else:
            try:
                trace = parse_trace(folder / "trace.txt")
                found, blocks, events = check(scenario, bits, words, word_lines, trace)
                problems += found
            except (ValueError, IndexError) as error:
                problems.append(f"check could not run: {error}")
        summary = f"{len(words)} words, {errors} bit errors"
        if problems:
            failures += 1
            print(f"FAIL {scenario.name} ({summary})", flush=True)
            for problem in problems:
                print("  " + problem)
        else:
            print(f"ok   {scenario.name} ({summary}, {len(blocks)} blocks, "
                  f"events {[kind for kind, _ in events]})", flush=True)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
