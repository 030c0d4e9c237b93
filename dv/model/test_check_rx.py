#!/usr/bin/env python3
# Receive checker self-test

import argparse
import pathlib
import sys
import time
import traceback

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import channel, frame, gf  # noqa: E402
from plm_model.ctrlcheck import CtrlCheck  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.rxcheck import RxCheck  # noqa: E402
from plm_model.rxline import BLOCK_BITS, receive_stream  # noqa: E402
from plm_model.trace import TraceError, format_record, hex512, parse_text  # noqa: E402

LATENCY = 3179
FIRST_WORD_EDGE = 20
failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def line_stream(code, frames, ber, seed):
    rng = np.random.default_rng(seed)
    encoder = frame.Encoder()
    previous_words = 0
    bits = []
    for index in range(frames):
        used = int(rng.integers(0, frame.SLOTS[code] + 1))
        raw = rng.integers(0, 256, (used, frame.W // 8), dtype=np.uint8)
        words = [int.from_bytes(row.tobytes(), "little") for row in raw]
        fields = FrameFields(frame_count=index, code=code, next_code=code, prev_words=previous_words)
        bits.append(encoder.encode(fields, words + [None] * (frame.SLOTS[code] - used)).reshape(-1))
        previous_words = used
    stream, _ = channel.random_flips(np.concatenate(bits), ber, seed)
    return stream


def line_words(code, frames, ber, seed):
    return channel.stream_to_words(line_stream(code, frames, ber, seed))


def build_trace(words, passes_writes=(), passes=lambda period: 5, edges=None, timing=(0, LATENCY), slips=(),
                issued=None, traced=None):
    """Trace lines of a line with client words N valid words plus C cycles after their last line word.

    edges gives the edge of every valid line word (a continuous line by default), timing is (N, C)
    and slips holds (line word, dropped) of every slip record. issued cuts the passes of the
    model as in WindowDecoder, and traced, a dict of period to (groups issued, groups skipped),
    adds pass records, with the boundary two valid words after the start of the block.
    """
    stream = channel.words_to_stream(words)
    result = receive_stream(stream, passes, issued=issued)
    records = {}
    if edges is None:
        edges = [FIRST_WORD_EDGE + index for index in range(len(words))]
    boundaries = [edges[start // frame.W + 2] for _, start in sorted(result.starts.items())
                  if start // frame.W + 2 < len(edges)]
    for period, (groups, skipped) in sorted((traced or {}).items()):
        if period + 1 < len(boundaries):
            written = boundaries[period + 1]
            records.setdefault(written, []).append(format_record("P", written, str(boundaries[period]), str(groups)))
            if skipped:
                records.setdefault(written, []).append(format_record("K", written, str(skipped)))
    for edge, word in zip(edges, words):
        records.setdefault(edge, []).append(format_record("I", edge, hex512(word)))
    for edge, address, data in passes_writes:
        records.setdefault(edge, []).insert(0, format_record("W", edge, f"{address:03x}", f"{data:08x}", "0"))
    for word, dropped in slips:
        records.setdefault(edges[word], []).append(format_record("S", edges[word], str(int(dropped))))
    end = edges[-1] + 10
    words_after, cycles = timing
    for (data, tuser, tlast), bit in zip(result.beats(), result.last_bits()):
        word = bit // frame.W + words_after
        if word >= len(edges):
            break
        edge = edges[word] + cycles
        if edge <= end:
            records.setdefault(edge, []).append(format_record("X", edge, hex512(data), str(tuser), str(tlast)))
    lines = ["M test selftest", "M seed 1", "H 0 0", "H 2 1"]
    for edge in sorted(records):
        lines += records[edge]
    lines.append(format_record("E", end))
    return lines


def judge(lines):
    """Failures of the checker on a trace, or the parse error as one failure."""
    try:
        return RxCheck(parse_text("\n".join(lines) + "\n")).run()
    except TraceError as error:
        return [f"trace error: {error}"]


def replace_first(lines, kind, change, skip=0):
    out = list(lines)
    for index, line in enumerate(out):
        if line.startswith(kind + " "):
            if skip == 0:
                out[index] = change(line)
                return out
            skip -= 1
    raise ValueError(f"no {kind} line")


def link_cases():
    print("slip: a dropped bit in frame 9 of a clean T3 line", flush=True)
    stream = line_stream(gf.CODE_T3, 20, 0.0, 7)
    position = 9 * BLOCK_BITS + 70001
    words = channel.stream_to_words(channel.drop_bit(stream, position))
    lines = build_trace(words, slips=[(position // frame.W, True)])
    found = judge(lines)
    expect(not found, f"a correct trace with a slip fails: {found[:1]}")

    # Lose the last word of the marked lock block, its tlast, or move the tlast one word early
    beats = [index for index, line in enumerate(lines) if line.startswith("X ")]
    last = next(index for index in beats if lines[index].endswith(" 1 1"))
    expect(judge(lines[:last] + lines[last + 1:]), "a marked block without its last word passes")
    untagged = list(lines)
    untagged[last] = lines[last][:-1] + "0"
    expect(judge(untagged), "a marked block without tlast passes")
    early = list(lines)
    early[beats[beats.index(last) - 1]] = early[beats[beats.index(last) - 1]][:-1] + "1"
    expect(judge(early[:last] + early[last + 1:]), "a marked block one word short with its tlast passes")

    # Kill the line for 2,500 words after the slip, so lock is lost and relock comes too late
    cut = position // frame.W
    dead = build_trace(words[:cut + 1] + [0] * 2500 + words[cut + 1:], slips=[(cut, True)])
    expect(any("relock" in text for text in judge(dead)), "a relock beyond 1,800 words passes")
    aside = lines[:4] + ["S 10 1"] + lines[4:]
    expect(any("slip record" in text for text in judge(aside)), "a slip record without a line word passes")

    print("gaps: client words a fixed number of valid words and cycles after their line word", flush=True)
    rng = np.random.default_rng(9)
    words = channel.stream_to_words(stream)
    steps = 1 + (rng.random(len(words)) < 0.05) * rng.integers(1, 300, len(words))
    edges = list(FIRST_WORD_EDGE + np.cumsum(steps) - steps[0])
    lines = build_trace(words, edges=edges, timing=(3160, 20))
    found = judge(lines)
    expect(not found, f"a correct trace with line gaps fails: {found[:1]}")
    constant = build_trace(words, edges=edges, timing=(0, LATENCY))
    expect(any("before block" in text for text in judge(constant)), "a constant cycle latency across gaps passes")
    beats = [index for index, line in enumerate(lines) if line.startswith("X ")]
    late = next(index for index, following in zip(beats[900:], beats[901:])
                if int(lines[following].split(" ")[1]) > int(lines[index].split(" ")[1]) + 1)
    parts = lines[late].split(" ")
    delayed = list(lines)
    delayed[late] = " ".join([parts[0], str(int(parts[1]) + 1)] + parts[2:])
    expect(any("latency" in text for text in judge(delayed)), "a late client word on a line with gaps passes")
    long = build_trace(words, edges=edges, timing=(3300, 80))
    expect(any("latency" in text for text in judge(long)), "N + C above 3,375 cycles passes")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--group", choices=("all", "base", "link"), default="all")
    options = parser.parse_args()
    start = time.time()
    if options.group in ("all", "link"):
        link_cases()
    if options.group in ("all", "base"):
        base_cases()
        cut_cases()
        reset_cases()

    print(f"test_check_rx: {len(failures)} failures in {time.time() - start:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


def base_cases():
    print("clean T3 line at five passes", flush=True)
    words = line_words(gf.CODE_T3, 20, 0.0, 3)
    lines = build_trace(words)
    expect(not judge(lines), f"a correct trace fails: {judge(lines)[:1]}")

    print("broken traces must fail", flush=True)
    expect(judge([line for line in lines if not line.startswith("X ")]), "a trace without X lines passes")
    expect(judge(lines[:-1]), "a trace without its E line passes")
    expect(judge(lines[:40] + ["I 12 zz"] + lines[40:]), "an unparsed line passes")
    expect(judge(lines[:40] + ["Z 12 0"] + lines[40:]), "an unknown record kind passes")

    def flip_data(line):
        parts = line.split(" ")
        parts[2] = format(int(parts[2], 16) ^ 1 << 300, "0128x")
        return " ".join(parts)

    expect(judge(replace_first(lines, "X", flip_data, skip=900)), "a wrong data bit passes")
    expect(judge(replace_first(lines, "X", lambda line: line[:-3] + "1 " + line[-1], skip=900)),
           "a wrong tuser passes")
    expect(judge(replace_first(lines, "X", lambda line: line[:-1] + "1", skip=900)), "a wrong tlast passes")

    # Delay one client word by an edge where the next one leaves room
    beats = [index for index, line in enumerate(lines) if line.startswith("X ")]
    late = next(index for index, following in zip(beats[900:], beats[901:])
                if int(lines[following].split(" ")[1]) > int(lines[index].split(" ")[1]) + 1)
    parts = lines[late].split(" ")
    delayed = list(lines)
    delayed[late] = " ".join([parts[0], str(int(parts[1]) + 1)] + parts[2:])
    expect(any("latency" in text for text in judge(delayed)), "a late client word passes")

    # Drop the tail of the client stream
    cut = [line for line in lines if not (line.startswith("X ") and int(line.split(" ")[1]) > 8000)]
    expect(any("missing" in text for text in judge(cut)), "a missing block passes")

    print("T4 line with errors and an RX_PASSES change", flush=True)
    words = line_words(gf.CODE_T4, 22, 2.0e-3, 5)

    # The lock block starts at word 900, so period p starts near edge 920 + 450 p
    write_edge = FIRST_WORD_EDGE + 900 + 450 * 8 + 200
    lines = build_trace(words, [(write_edge, 0x020, 1)], lambda period: 5 if period <= 8 else 1)
    expect(not judge(lines), f"a trace with an RX_PASSES change fails: {judge(lines)[:1]}")
    wrong = build_trace(words, [(write_edge, 0x020, 1)], lambda period: 5 if period <= 6 else 1)
    expect(judge(wrong), "a change applied two periods early passes")


def cut_cases():
    print("T4 line with errors and passes cut short by the issue deadline", flush=True)
    words = line_words(gf.CODE_T4, 22, 3.0e-3, 11)
    traced = {period: (300, 0) for period in range(7, 16)}
    traced.update({9: (130, 170), 10: (0, 300), 11: (0, 300), 12: (7, 293)})
    cut = {period: groups for period, (groups, _) in traced.items()}
    lines = build_trace(words, issued=cut.get, traced=traced)
    found = judge(lines)
    expect(not found, f"a trace with cut passes fails: {found[:1]}")
    whole = build_trace(words, traced={period: (300, 0) for period in traced})
    expect(whole != lines, "cutting two passes changes no client word")
    claimed = build_trace(words, traced=traced)
    expect(judge(claimed), "client words of whole passes pass against records of cut passes")
    uncounted = dict(traced)
    uncounted[9] = (130, 160)
    found = judge(build_trace(words, issued=cut.get, traced=uncounted))
    expect(any("counts 160 skipped" in text for text in found), "a skip count that misses groups passes")
    beyond = dict(traced)
    beyond[10] = (301, 0)
    found = judge(build_trace(words, issued={**cut, 10: 301}.get, traced=beyond))
    expect(any("its pairs hold 300" in text for text in found), "a pass beyond its pairs passes")


def epoch_bounds(checker):
    return [(epoch.start, epoch.end, epoch.edges, epoch.beat_edges) for epoch in checker.epochs]


def reset_cases():
    print("receive epochs around soft and hardware resets", flush=True)
    word = hex512(1)
    lines = ["M test selftest", "H 0 0", "H 2 1",
             format_record("I", 3, word), format_record("X", 3, word, "0", "0"),
             format_record("W", 10, "004", "00000002", "0"),
             format_record("I", 10, word), format_record("X", 10, word, "0", "1"),
             format_record("I", 11, word),
             format_record("W", 20, "004", "00000000", "0"),
             format_record("I", 21, word), format_record("I", 22, word), format_record("X", 22, word, "0", "0"),
             "H 30 0", format_record("I", 31, word), "H 33 1",
             format_record("I", 33, word), format_record("I", 34, word), format_record("X", 35, word, "0", "0"),
             format_record("E", 40)]

    # Soft reset written at edge c ends the epoch at c and its release starts one at c + 2
    # The line port takes a word at the edge where the reset ends (c + 1 after a soft release)
    wanted = [(3, 10, [3, 10], [3, 10]), (22, 29, [21, 22], [22]), (34, 40, [33, 34], [35])]
    rx = RxCheck(parse_text("\n".join(lines) + "\n"))
    rx.split()
    expect(epoch_bounds(rx) == wanted, f"receive checker epochs {epoch_bounds(rx)}, expected {wanted}")
    expect(not rx.failures, f"traffic inside the epochs fails: {rx.failures[:1]}")
    ctrl = CtrlCheck(parse_text("\n".join(lines) + "\n"), log=lambda text: None)
    ctrl.split()
    expect(epoch_bounds(ctrl) == wanted, f"control checker epochs {epoch_bounds(ctrl)}, expected {wanted}")
    expect([epoch.hardware for epoch in ctrl.epochs] == [0, 0, 1],
           f"hardware reset count by epoch {[epoch.hardware for epoch in ctrl.epochs]}, expected [0, 0, 1]")
    expect(ctrl.rx_reset_edges == [10, 20] and ctrl.hardware_resets == [0, 30],
           f"reset edges {ctrl.rx_reset_edges} and {ctrl.hardware_resets}, expected [10, 20] and [0, 30]")

    # Client words and slips while the receiver is held in reset
    for extra, name in ((format_record("X", 11, word, "0", "0"), "client word"),
                        (format_record("X", 21, word, "0", "0"), "client word"),
                        (format_record("S", 32, "1"), "slip record")):
        check = RxCheck(parse_text("\n".join(lines[:-1] + [extra, lines[-1]]) + "\n"))
        check.split()
        expect(any(f"{name} while the receiver is in reset" in text for text in check.failures),
               f"{extra[:8]}... in a reset passes")


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        sys.exit(1)
