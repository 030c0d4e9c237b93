#!/usr/bin/env python3
# Transmit model and checker self-test

import pathlib
import random
import sys
import time
import traceback

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import frame, gf  # noqa: E402
from plm_model.trace import TraceError, parse_text  # noqa: E402
from plm_model.txcheck import TxCheck  # noqa: E402
from plm_model.txgen import TxStimulus, write_trace  # noqa: E402
from test_frame import crc_by_division  # noqa: E402

RESET_END = 10
COMMIT_LEAD = 16
FRAME_EDGES = 450

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def check_records(records, quiet=True):
    trace = parse_text("\n".join(records) + "\n")
    return TxCheck(trace, log=(lambda text: None) if quiet else print).run()


def line_words(records):
    words = {}
    for record in records:
        if record.startswith("L "):
            _, edge, value = record.split(" ")
            words[int(edge)] = int(value, 16)
    return words


def block_at(words, first_edge):
    return frame.words_to_block([words[first_edge + word] for word in range(frame.WORDS)])


def fields_of(block):
    align, copies = frame.overhead_copies(block)
    decoded = []
    for copy in copies:
        data = copy & ((1 << 48) - 1)
        crc_ok = crc_by_division(data) == copy >> 48
        decoded.append((frame.unpack_copy(copy)[0], crc_ok))
    return align, copies, decoded


def pair_syndromes(previous, block):
    return gf.syndromes(frame.codewords(previous, block))


def client_word(edge):
    return (edge * 0x9E3779B97F4A7C15) << 300 | edge


def directed_timing():
    print("directed: reset end, slot decisions and prev_words", flush=True)
    offered = {RESET_END + 1, RESET_END + 2, RESET_END + 3, RESET_END + 7}
    stimulus = TxStimulus(
        end_edge=RESET_END + 2 * FRAME_EDGES + COMMIT_LEAD + 5,
        resets={0: 0, RESET_END: 1},
        offers=lambda edge: client_word(edge) if edge in offered else None,
        name="tx_directed_timing",
    )
    records, _ = write_trace(stimulus)
    words = line_words(records)
    first = RESET_END + COMMIT_LEAD
    expect(min(words) == first, f"first line word at edge {min(words)}, expected {first}")
    expect(all(edge in words for edge in range(first, stimulus.end_edge + 1)), "line words are not continuous")
    expect(words[first] & ((1 << 64) - 1) == frame.ALIGN_WORD, "alignment word missing from word 0")

    block0 = block_at(words, first)
    block1 = block_at(words, first + FRAME_EDGES)
    slots0 = frame.payload_words(block0, frame.CODE_T3, 5)
    expected0 = [client_word(RESET_END + 1), client_word(RESET_END + 2), client_word(RESET_END + 3), 0, 0]
    expect(slots0 == expected0, "frame 0 slots do not hold the words accepted before each decision")
    slots1 = frame.payload_words(block1, frame.CODE_T3, 2)
    expect(slots1 == [client_word(RESET_END + 7), 0], "word accepted at the slot 3 decision edge is not in frame 1 slot 0")

    _, _, decoded0 = fields_of(block0)
    _, copies1, decoded1 = fields_of(block1)
    expect(all(ok for _, ok in decoded0 + decoded1), "a transmitted copy fails the CRC by polynomial division")
    expect(len(set(copies1)) == 1, "frame 1 copies differ")
    expect(decoded0[0][0].prev_words == 0 and decoded1[0][0].prev_words == 3, "prev_words is not 0 then 3")
    expect(decoded1[0][0].frame_count == 1, "frame 1 count is not 1")

    zero = np.zeros((frame.N, frame.N), dtype=np.uint8)
    expect(not pair_syndromes(zero, block0)[:, :3].any(), "pair (B(-1), B0) has nonzero syndromes")
    expect(not pair_syndromes(block0, block1)[:, :3].any(), "pair (B0, B1) has nonzero syndromes")
    expect(not check_records(records), "checker rejects the directed timing trace")
    return records


def directed_switch():
    print("directed: switch arming, refusal, countdown and injection", flush=True)
    target = 20
    commit1 = RESET_END + FRAME_EDGES
    apb = {
        100: ("W", 0x010, 1),
        102: ("W", 0x014, 5),
        104: ("R", 0x018, 0),
        106: ("W", 0x008, 1),
        108: ("R", 0x008, 0),
        110: ("W", 0x014, target),
        112: ("R", 0x018, 0),
        114: ("W", 0x010, 0),
        116: ("R", 0x010, 0),
        118: ("R", 0x014, 0),
        commit1: ("W", 0x01C, 1 << 31 | 9 << 9 | 7),
        commit1 + 2: ("R", 0x01C, 0),
        commit1 + FRAME_EDGES + 2: ("R", 0x01C, 0),
        commit1 + 4: ("R", 0x018, 0),
        RESET_END + target * FRAME_EDGES + 2: ("R", 0x018, 0),
        RESET_END + target * FRAME_EDGES + 4: ("R", 0x008, 0),
    }
    rng = random.Random(5)
    stimulus = TxStimulus(
        end_edge=RESET_END + (target + 1) * FRAME_EDGES + COMMIT_LEAD + 2,
        resets={0: 0, RESET_END: 1},
        offers=lambda edge: rng.getrandbits(512) if rng.random() < 0.87 else None,
        apb=apb,
        name="tx_directed_switch",
    )
    records, _ = write_trace(stimulus)
    reads = {int(r.split(" ")[1]): int(r.split(" ")[3], 16) for r in records if r.startswith("R ")}

    # Hand-derived register values
    expect(reads[104] == 0x2, f"TX_STATUS after refused target reads 0x{reads[104]:x}, expected 0x2")
    expect(reads[108] & 3 == 0, "IRQ_STATUS.TX_REFUSED not cleared by W1C")
    expected_status = 1 | 1 << 3 | target << 4
    expect(reads[112] == expected_status, f"TX_STATUS when armed reads 0x{reads[112]:x}, expected 0x{expected_status:x}")
    expect(reads[116] == 1, "TX_CODE_NEXT changed by a write while pending")
    expect(reads[118] == target, "TX_SWITCH_AT does not read the accepted target")
    expect(reads[commit1 + 2] == (1 << 31 | 9 << 9 | 7), "TX_INJECT arm not readable before its commit")
    expect(reads[commit1 + FRAME_EDGES + 2] == (9 << 9 | 7), "TX_INJECT arm still set after its commit")
    expected_status = 1 | 1 << 1 | 1 << 3 | (target - 1) << 4 | 1 << 16
    expect(reads[commit1 + 4] == expected_status, f"TX_STATUS in frame 1 reads 0x{reads[commit1 + 4]:x}")
    expected_status = 1 << 1 | 1 << 2 | 1 << 3 | target << 16
    switch_read = reads[RESET_END + target * FRAME_EDGES + 2]
    expect(switch_read == expected_status, f"TX_STATUS in the switch frame reads 0x{switch_read:x}")
    expect(reads[RESET_END + target * FRAME_EDGES + 4] & 3 == 3, "IRQ_STATUS.TX_SWITCHED not set")

    # Frame fields and codeword checks from the line words alone
    words = line_words(records)
    previous = np.zeros((frame.N, frame.N), dtype=np.uint8)
    blocks = []
    for index in range(target + 1):
        block = block_at(words, RESET_END + COMMIT_LEAD + index * FRAME_EDGES)
        _, _, decoded = fields_of(block)
        fields = decoded[0][0]
        if index == 0:
            want = (frame.CODE_T3, frame.CODE_T3, 0)
        elif index < target:
            want = (frame.CODE_T3, frame.CODE_T4, target - index)
        else:
            want = (frame.CODE_T4, frame.CODE_T4, 0)
        seen = (fields.code, fields.next_code, fields.countdown)
        expect(seen == want, f"frame {index} code, next_code, countdown {seen}, expected {want}")
        expect(all(ok for _, ok in decoded), f"frame {index} copy fails its CRC")
        blocks.append(block)

    # Injected bit shows as one bad codeword in each pair around frame 2
    for index in range(target + 1):
        code = frame.CODE_T4 if index == target else frame.CODE_T3
        syn = pair_syndromes(previous, blocks[index])
        used = 4 if code == frame.CODE_T4 else 3
        bad = np.nonzero(syn[:, :used].any(axis=1))[0].tolist()
        want = [7] if index == 2 else [9] if index == 3 else []
        expect(bad == want, f"pair ending in frame {index} has bad codewords {bad}, expected {want}")
        previous = blocks[index]
    expect(not check_records(records), "checker rejects the directed switch trace")
    return records


def directed_soft_reset():
    print("directed: soft reset, staged code and frame 0 after it", flush=True)
    clear_edge = 1100
    apb = {
        1000: ("W", 0x004, 1),
        1010: ("W", 0x010, 1),
        1012: ("W", 0x014, 40),
        1014: ("R", 0x018, 0),
        clear_edge: ("W", 0x004, 0),
        clear_edge + 4: ("R", 0x018, 0),
    }
    rng = random.Random(9)
    stimulus = TxStimulus(
        end_edge=clear_edge + 1 + COMMIT_LEAD + 2 * FRAME_EDGES,
        resets={0: 0, RESET_END: 1},
        offers=lambda edge: rng.getrandbits(512),
        apb=apb,
        name="tx_directed_soft_reset",
    )
    records, _ = write_trace(stimulus)
    words = line_words(records)
    reads = {int(r.split(" ")[1]): int(r.split(" ")[3], 16) for r in records if r.startswith("R ")}
    restart = clear_edge + 1 + COMMIT_LEAD
    expect(not any(1002 <= edge < restart for edge in words), "line words while held in soft reset")
    expect(restart in words and restart - 1 not in words, "frame 0 after the soft reset is not at the clear edge + 17")
    expect(reads[1014] == 0x2, f"TX_STATUS in soft reset reads 0x{reads[1014]:x}, expected 0x2")
    expect(reads[clear_edge + 4] == (1 << 1 | 1 << 2 | 1 << 3), "TX_STATUS after the soft reset does not show T4")
    block0 = block_at(words, restart)
    block1 = block_at(words, restart + FRAME_EDGES)
    _, _, decoded = fields_of(block0)
    expect(decoded[0][0].code == frame.CODE_T4 and decoded[0][0].frame_count == 0, "frame 0 after soft reset")
    zero = np.zeros((frame.N, frame.N), dtype=np.uint8)
    expect(not pair_syndromes(zero, block0).any(), "pair (B(-1), B0) after soft reset is not a T4 codeword set")
    expect(not pair_syndromes(block0, block1).any(), "pair (B0, B1) after soft reset is not a T4 codeword set")
    expect(not check_records(records), "checker rejects the soft reset trace")


def random_run():
    print("random: 20 frames at the full client rate with register traffic", flush=True)
    rng = random.Random(12345)
    apb = {}
    edge = 40
    while edge < 9000:
        choice = rng.randrange(6)
        if choice == 0:
            apb[edge] = ("W", 0x010, rng.randrange(2))
        elif choice == 1:
            apb[edge] = ("W", 0x014, rng.randrange(0, 40))
        elif choice == 2:
            apb[edge] = ("W", 0x01C, rng.randrange(2) << 31 | rng.randrange(490) << 9 | rng.randrange(490))
        elif choice == 3:
            apb[edge] = ("W", 0x008, 3)
        else:
            apb[edge] = ("R", rng.choice([0x008, 0x010, 0x014, 0x018, 0x01C]), 0)
        edge += rng.randrange(2, 200)
    stimulus = TxStimulus(
        end_edge=RESET_END + 20 * FRAME_EDGES + COMMIT_LEAD,
        resets={0: 0, RESET_END: 1},
        offers=lambda edge: rng.getrandbits(512) if rng.random() < 0.868 else None,
        apb=apb,
        name="tx_random",
    )
    records, _ = write_trace(stimulus)
    start = time.time()
    result = check_records(records, quiet=False)
    seconds = time.time() - start
    expect(not result, f"checker rejects the random trace: {result[:2]}")
    expect(seconds < 10.0, f"checker took {seconds:.1f} s for 20 frames")
    print(f"  checked {sum(r.startswith('L ') for r in records)} line words in {seconds:.1f} s", flush=True)
    return records


def mutate(records, index, new=None, delete=False):
    changed = list(records)
    if delete:
        del changed[index]
    else:
        changed[index] = new
    return changed


def must_fail(name, records):
    try:
        result = check_records(records)
    except TraceError as error:
        result = [str(error)]
    expect(bool(result), f"checker accepts the mutated trace: {name}")
    if result:
        print(f"  rejected {name}: {result[0].splitlines()[0][:100]}", flush=True)


def mutations(records):
    print("mutations: every damaged trace must be rejected", flush=True)
    line_index = [i for i, r in enumerate(records) if r.startswith("L ")]
    read_index = [i for i, r in enumerate(records) if r.startswith("R ")]
    accept_index = [i for i, r in enumerate(records) if r.startswith("A ")]
    end_index = [i for i, r in enumerate(records) if r.startswith("E ")][0]

    target = records[line_index[1000]]
    kind, edge, value = target.split(" ")
    flipped = format(int(value, 16) ^ (1 << 300), "0128x")
    must_fail("one line bit flipped", mutate(records, line_index[1000], f"L {edge} {flipped}"))
    must_fail("one line word missing", mutate(records, line_index[2000], delete=True))
    must_fail("no E line", mutate(records, end_index, delete=True))
    must_fail("no L lines", [r for r in records if not r.startswith("L ")])
    must_fail("unparsed line", mutate(records, 5, records[5] + " junk"))
    must_fail("unknown record", records[:10] + ["Z 12 0"] + records[10:])
    must_fail("one client word dropped", mutate(records, accept_index[200], delete=True))

    kind, edge, address, data, slverr = records[read_index[-1]].split(" ")
    wrong = format(int(data, 16) ^ 1, "08x")
    must_fail("register read changed", mutate(records, read_index[-1], f"R {edge} {address} {wrong} {slverr}"))

    shifted = [r.replace(f"H {RESET_END} 1", f"H {RESET_END + 1} 1") if r.startswith("H ") else r for r in records]
    must_fail("reset end moved by one edge", shifted)
    must_fail("no reset at the start", [r for r in records if not r.startswith("H ")])
    extra = records[:end_index] + [f"L {int(records[end_index].split(' ')[1]) + 1} {'0' * 128}"]
    must_fail("record after the end edge", extra + [records[end_index]])


def main():
    start = time.time()
    directed_timing()
    directed_switch()
    directed_soft_reset()
    records = random_run()
    mutations(records)
    print(f"test_check_tx: {len(failures)} failures in {time.time() - start:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        sys.exit(1)
