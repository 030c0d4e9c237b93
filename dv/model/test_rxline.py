#!/usr/bin/env python3
# Receive framer model self-test

import argparse
import pathlib
import sys
import time
import traceback
from dataclasses import replace

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import channel, frame, gf, rxgen, tx  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.rxline import BLOCK_BITS, receive_stream  # noqa: E402

T3 = gf.CODE_T3
T4 = gf.CODE_T4
LOCK_FRAME = 2
DELIVERY_LAG = 7
failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def code_name(code):
    return f"T{3 + code}"


class Sent:
    """Frames encoded by the model's transmit side, with the client words of each."""

    def __init__(self, fields, rng, full=False):
        self.fields = fields
        self.codes = [item.code for item in fields]
        self.blocks, self.payloads = rxgen.encode_frames(fields, rng, full)

    def stream(self, rng, offset):
        return rxgen.blocks_stream(self.blocks, rng, offset)


def plain_fields(count, code):
    return [FrameFields(frame_count=index, code=code, next_code=code) for index in range(count)]


def switch_fields(count, first_code, announce_from, switch_at):
    """Fields a transmitter sends for one switch armed at announce_from and taken at switch_at."""
    fields = []
    for index in range(count):
        code = first_code if index < switch_at else 1 - first_code
        item = FrameFields(frame_count=index, code=code, next_code=code)
        if announce_from <= index < switch_at:
            item.next_code = 1 - first_code
            item.countdown = switch_at - index
        fields.append(item)
    return fields


def whole_words(stream):
    return stream[:stream.size // frame.W * frame.W]


def copy_start(frame_start, copy):
    return frame_start + frame.AW_BITS + frame.FF_BITS * copy


def put_copy(stream, frame_start, copy, value):
    start = copy_start(frame_start, copy)
    stream[start:start + frame.FF_BITS] = frame.int_to_bits(value, frame.FF_BITS)


def break_copies(stream, frame_start, copies=(0, 1, 2)):
    # One inverted data bit per copy fails its CRC and stays correctable
    for copy in copies:
        stream[copy_start(frame_start, copy) + 3] ^= 1


def check_blocks(label, result, sent, frame_of, marked, flagged=(), last_index=None):
    """Compare every delivery with the transmitted frame its block index stands for."""
    expect(result is not None, f"{label}: no lock")
    if result is None:
        return
    expect(result.marked == set(marked), f"{label}: marked blocks {sorted(result.marked)}, expected {sorted(marked)}")
    indices = [delivery.index for delivery in result.deliveries]
    expect(indices == list(range(len(indices))), f"{label}: blocks delivered out of order {indices[:12]}")
    if last_index is not None:
        expect(indices and indices[-1] >= last_index, f"{label}: only blocks up to {indices[-1:]} delivered")
    for index, number in frame_of.items():
        if index in result.codes:
            expect(result.codes[index] == sent.codes[number],
                   f"{label}: block {index} (frame {number}) in {code_name(result.codes[index])}, "
                   f"sent in {code_name(sent.codes[number])}")
    for delivery in result.deliveries:
        index = delivery.index
        code = result.codes[index]
        if index in marked:
            expect(delivery.bad and delivery.words == [0] * frame.SLOTS[code],
                   f"{label}: marked block {index} is not {frame.SLOTS[code]} flagged zero words")
        elif index in flagged:
            expect(delivery.bad, f"{label}: block {index} should be flagged")
        else:
            number = frame_of.get(index)
            good = number is not None and delivery.words == sent.payloads[number] and not delivery.bad
            expect(good, f"{label}: block {index} (frame {number}) differs from what was sent, "
                         f"flag {int(delivery.bad)} {delivery.reasons}")


def events(result, word):
    return [(index, text) for index, text in result.framing.events if word in text]


def slip_case(rng, code, dropped, position_kind):
    """One bit dropped or inserted inside frame 10, the slip block is then block 9."""
    label = f"{code_name(code)} {'drop' if dropped else 'insert'} at {position_kind}"
    print(f"slip: {label}", flush=True)
    frames = 22
    sent = Sent(plain_fields(frames, code), rng)
    offset = int(rng.integers(0, frame.W))
    stream = sent.stream(rng, offset)

    # Pick the moved bit in the payload part of frame 10
    slip_frame = 10
    first = offset + slip_frame * BLOCK_BITS + 2 * frame.W
    last = offset + (slip_frame + 1) * BLOCK_BITS - 2 * frame.W
    if position_kind == "random bit":
        position = int(rng.integers(first, last))
    else:
        word = int(rng.integers(first // frame.W + 1, last // frame.W))
        position = word * frame.W + (0 if position_kind == "word offset 0" else frame.W - 1)
    if dropped:
        stream = channel.drop_bit(stream, position)
    else:
        stream = channel.insert_bit(stream, position, int(rng.integers(0, 2)))
    result = receive_stream(whole_words(stream), 5)

    slip_block = slip_frame + 1 - LOCK_FRAME
    marked = {0, slip_block} | set(range(slip_block - DELIVERY_LAG, slip_block))
    frame_of = {index: index + LOCK_FRAME for index in range(frames - LOCK_FRAME)}
    check_blocks(label, result, sent, frame_of, marked, last_index=slip_block + 2)
    if result is None:
        return
    slips = events(result, "slip")
    shift = -1 if dropped else 1
    expect([index for index, _ in slips] == [slip_block], f"{label}: slips declared at {slips}")
    expect(result.starts.get(slip_block) == offset + (slip_frame + 1) * BLOCK_BITS + shift,
           f"{label}: slip block starts at {result.starts.get(slip_block)}")
    expect(result.counters.slips == 1, f"{label}: {result.counters.slips} slips counted")

    # The block after the slip block is the first unmarked one
    distance = result.starts[slip_block + 1] // frame.W - position // frame.W
    expect(distance <= 4 * frame.WORDS, f"{label}: first unmarked block {distance} words after the slip")


def garbage_case(rng, jump, label, lock_frame_after, fields=None):
    """Random bits from inside frame 10 to frame 14, then the line jumps by jump bits."""
    print(f"loss: {label}", flush=True)
    frames = 30
    sent = Sent(fields or plain_fields(frames, T3), rng)
    offset = 1000
    stream = sent.stream(rng, offset)
    start = offset + 10 * BLOCK_BITS + 1000
    end = offset + 14 * BLOCK_BITS
    stream[start:end] = rng.integers(0, 2, end - start, dtype=np.uint8)
    stream = np.concatenate([stream[:end], rng.integers(0, 2, jump, dtype=np.uint8), stream[end:]])
    result = receive_stream(whole_words(stream), 5)

    # Frames 11 to 13 are bad, the loss falls on the expected start of frame 14 (block 12)
    loss_block = 14 - LOCK_FRAME
    relock_block = loss_block
    marked = {0, relock_block} | set(range(loss_block - DELIVERY_LAG, loss_block))
    frame_of = {index: index + LOCK_FRAME for index in range(loss_block)}
    frame_of.update({relock_block + step: lock_frame_after + step for step in range(frames - lock_frame_after)})
    check_blocks(label, result, sent, frame_of, marked, last_index=relock_block + 3)
    if result is None:
        return
    losses = events(result, "loss")
    locks = events(result, "lock at bit")
    expect([index for index, _ in losses] == [loss_block], f"{label}: losses {losses}")
    expect([index for index, _ in locks] == [0, relock_block], f"{label}: locks {locks}")
    expect(result.starts.get(relock_block) == offset + lock_frame_after * BLOCK_BITS + jump,
           f"{label}: relock block starts at {result.starts.get(relock_block)}")
    kinds = [take.kind for take in result.framing.takes()][loss_block - 3:loss_block]
    expect(kinds == ["bad"] * 3, f"{label}: frames before the loss judged {kinds}")


def loss_cases(rng):
    # Expected offset of frame 14 is bit 1000 + 14 * 230400, at offset 488 of its word
    expected_bit = 1000 + 14 * BLOCK_BITS
    phase = expected_bit % frame.W
    garbage_case(rng, 9, "jump of 9 bits within the word of the lost frame", 17)
    expect(phase + 9 < frame.W, "the short jump leaves the word of the lost frame")
    garbage_case(rng, frame.W - phase + 3, "jump into the next word", 16)


def unlocked_switch(rng):
    garbage_case(rng, 100, "switch to T4 at frame 15 while out of lock", 16, switch_fields(30, T3, 8, 15))


def switch_line(rng):
    """Line words of the transmit model with one switch from T3 to T4 at frame 22."""
    model = tx.TxModel()
    frames = 31
    end = 2 + frames * tx.BLOCK_EDGES + 20
    writes = {100: (tx.REG_TX_CODE_NEXT, 1), 2000: (tx.REG_TX_SWITCH_AT, 22)}
    for edge in range(end):
        rst_high = edge >= 2
        accepts = []
        if rst_high and model.tready() and rng.random() < 0.85:
            accepts.append(int.from_bytes(rng.bytes(64), "little"))
        write = writes.get(edge)
        model.step(edge, rst_high, accepts, [(write[0], write[1], False)] if write else [])
    sent_frames = model.frames[:frames]
    tx.build_line_words(sent_frames)
    sent = Sent.__new__(Sent)
    sent.codes = [item.fields.code for item in sent_frames]
    sent.payloads = [item.slots[:item.data_words] for item in sent_frames]
    sent.fields = [item.fields for item in sent_frames]
    words = [word for item in sent_frames for word in item.line_words]
    return sent, channel.words_to_stream(words)


def switch_cases(rng):
    print("switch: announced from frame 5, taken at frame 22", flush=True)
    sent, stream = switch_line(rng)
    expect(sent.codes[21] == T3 and sent.codes[22] == T4 and sent.fields[5].countdown == 17,
           "transmit model does not switch at frame 22")
    frames = len(sent.codes)
    result = receive_stream(stream, 5)
    frame_of = {index: index + LOCK_FRAME for index in range(frames - LOCK_FRAME)}
    check_blocks("switch", result, sent, frame_of, {0}, last_index=21)
    if result is not None:
        expect([index for index, _ in events(result, "announced")] == [5 - LOCK_FRAME],
               f"switch: announcements {events(result, 'announced')}")
        expect([index for index, _ in events(result, "taken")] == [22 - LOCK_FRAME],
               f"switch: switch taken {events(result, 'taken')}")

    print("switch: lock during the countdown loads it from the lock block", flush=True)
    start = 7 * BLOCK_BITS
    result = receive_stream(stream[start:], 5)
    frame_of = {index: index + 7 + LOCK_FRAME for index in range(frames - 7 - LOCK_FRAME)}
    check_blocks("lock in countdown", result, sent, frame_of, {0}, last_index=14)
    if result is not None:
        expect(not events(result, "announced"), "lock in countdown: announcement seen again")
        expect([index for index, _ in events(result, "taken")] == [22 - 7 - LOCK_FRAME],
               f"lock in countdown: switch taken {events(result, 'taken')}")

    print("switch: bad frames lose the first announcements and the switch frame", flush=True)
    sent = Sent(switch_fields(28, T3, 6, 18), rng)
    stream = sent.stream(rng, 64)
    for number in (6, 7, 18):
        break_copies(stream, 64 + number * BLOCK_BITS)
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + LOCK_FRAME for index in range(28 - LOCK_FRAME)}
    check_blocks("lost announcement", result, sent, frame_of, {0}, last_index=18)
    if result is not None:
        kinds = {take.index: take.kind for take in result.framing.takes()}
        expect([kinds[number - LOCK_FRAME] for number in (6, 7, 18)] == ["bad"] * 3,
               "lost announcement: broken frames not judged bad")
        expect([index for index, _ in events(result, "announced")] == [8 - LOCK_FRAME],
               f"lost announcement: announcements {events(result, 'announced')}")

    print("switch: frames before the lock block do not feed the schedule", flush=True)
    fields = plain_fields(24, T3)
    for number in (0, 1):
        fields[number].next_code = T4
        fields[number].countdown = 5 - number
    sent = Sent(fields, rng)
    result = receive_stream(whole_words(sent.stream(rng, 300)), 5)
    frame_of = {index: index + LOCK_FRAME for index in range(24 - LOCK_FRAME)}
    check_blocks("early announcement", result, sent, frame_of, {0}, last_index=12)


def copy_cases(rng):
    print("schedule: two agreeing copies override it", flush=True)
    fields = plain_fields(24, T3)
    for number in range(12, 24):
        fields[number].code = T4
        fields[number].next_code = T4
    sent = Sent(fields, rng)
    stream = sent.stream(rng, 5)
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + LOCK_FRAME for index in range(24 - LOCK_FRAME)}
    check_blocks("override", result, sent, frame_of, {0}, last_index=13)
    if result is not None:
        expect([index for index, _ in events(result, "overridden")] == [12 - LOCK_FRAME],
               f"override: overrides {events(result, 'overridden')}")

    print("schedule: a lone disagreeing copy is ignored", flush=True)
    sent = Sent(plain_fields(24, T3), rng)
    stream = sent.stream(rng, 5)
    lone = FrameFields(frame_count=12, code=T4, next_code=T4)
    other = FrameFields(frame_count=12, code=T3, next_code=T3, prev_words=1)
    frame_start = 5 + 12 * BLOCK_BITS
    put_copy(stream, frame_start, 0, lone.copy_value())
    put_copy(stream, frame_start, 2, other.copy_value())
    result = receive_stream(whole_words(stream), 5)
    check_blocks("lone copy", result, sent, frame_of, {0}, last_index=13)
    if result is not None:
        expect(not events(result, "overridden") and not events(result, "announced"),
               f"lone copy: schedule changed {result.framing.events}")


def forge(stream, frame_start, copy, fields, **changes):
    put_copy(stream, frame_start, copy, replace(fields, **changes).copy_value())


def counts_of(result, frame_of, sent):
    """Blocks whose frame count differs from the count their frame was sent with."""
    takes = {take.index: take.frame_count for take in result.framing.takes()}
    return [(index, takes[index], sent.fields[number].frame_count)
            for index, number in frame_of.items()
            if index in takes and takes[index] != sent.fields[number].frame_count]


def agreement_cases(rng):
    print("agreement: forged counts of the switch frame in the countdown do not switch early", flush=True)
    sent = Sent(switch_fields(28, T3, 6, 18), rng)
    offset = 77
    stream = sent.stream(rng, offset)

    # Frame 17 has a forged copy 1, an intact copy 2 and a broken copy 3
    start = offset + 17 * BLOCK_BITS
    forge(stream, start, 0, sent.fields[17], frame_count=18)
    break_copies(stream, start, (2,))

    # Frame 13 has only copy 2, forged
    start = offset + 13 * BLOCK_BITS
    forge(stream, start, 1, sent.fields[13], frame_count=18)
    break_copies(stream, start, (0, 2))
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + LOCK_FRAME for index in range(28 - LOCK_FRAME)}
    check_blocks("forged count", result, sent, frame_of, {0}, last_index=18)
    if result is not None:
        expect(not counts_of(result, frame_of, sent), f"forged count: counts moved {counts_of(result, frame_of, sent)}")
        expect([index for index, _ in events(result, "taken")] == [18 - LOCK_FRAME],
               f"forged count: switch taken {events(result, 'taken')}")
        expect(not events(result, "overridden"), f"forged count: overrides {events(result, 'overridden')}")

    print("agreement: a third frame that is not agreed does not lock", flush=True)
    sent = Sent(plain_fields(24, T3), rng)
    offset = 300
    stream = sent.stream(rng, offset)
    start = offset + 2 * BLOCK_BITS
    forge(stream, start, 0, sent.fields[2], next_code=T4, countdown=3)
    break_copies(stream, start, (2,))
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + 3 for index in range(24 - 3)}
    check_blocks("unagreed lock block", result, sent, frame_of, {0}, last_index=12)
    if result is not None:
        expect(result.lock_bit == offset + 3 * BLOCK_BITS, f"unagreed lock block: lock at bit {result.lock_bit}")
        expect(not events(result, "announced") and not events(result, "overridden"),
               f"unagreed lock block: schedule changed {result.framing.events}")

    print("agreement: two unagreed frames in a row move the lock by two frames", flush=True)
    stream = sent.stream(rng, offset)
    start = offset + 2 * BLOCK_BITS
    forge(stream, start, 1, sent.fields[2], next_code=T4, countdown=2)
    break_copies(stream, start, (0, 2))
    start = offset + 3 * BLOCK_BITS
    forge(stream, start, 2, sent.fields[3], code=T4, next_code=T4)
    break_copies(stream, start, (0,))
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + 4 for index in range(24 - 4)}
    check_blocks("two unagreed", result, sent, frame_of, {0}, last_index=12)
    if result is not None:
        expect(result.lock_bit == offset + 4 * BLOCK_BITS, f"two unagreed: lock at bit {result.lock_bit}")

    print("agreement: a forged count in an unagreed third frame breaks every run through it", flush=True)
    stream = sent.stream(rng, offset)
    start = offset + 2 * BLOCK_BITS
    forge(stream, start, 0, sent.fields[2], frame_count=9)
    break_copies(stream, start, (2,))
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + 5 for index in range(24 - 5)}
    check_blocks("broken chain", result, sent, frame_of, {0}, last_index=10)
    if result is not None:
        expect(result.lock_bit == offset + 5 * BLOCK_BITS, f"broken chain: lock at bit {result.lock_bit}")

    print("agreement: a count jump is taken at the first agreed frame", flush=True)
    fields = plain_fields(26, T3)
    for number in range(12, 26):
        fields[number].frame_count = 488 + number
    sent = Sent(fields, rng)
    offset = 5
    stream = sent.stream(rng, offset)
    break_copies(stream, offset + 12 * BLOCK_BITS, (1, 2))
    result = receive_stream(whole_words(stream), 5)
    frame_of = {index: index + LOCK_FRAME for index in range(26 - LOCK_FRAME)}
    check_blocks("count jump", result, sent, frame_of, {0}, last_index=16)
    if result is not None:
        moved = counts_of(result, frame_of, sent)
        expect(moved == [(12 - LOCK_FRAME, 12, 500)], f"count jump: counts differing from the line {moved}")


def wrap_cases(rng):
    for first_count, label in ((65520, "switch after the wrap"), (65516, "switch frame 0")):
        print(f"wrap: counts from {first_count}, {label}", flush=True)
        fields = rxgen.switch_fields(first_count, 30, T3, (4, 20))
        line = rxgen.build_line(fields, rng, 61)
        result = receive_stream(line.stream, 5)
        frame_of = {index: index + LOCK_FRAME for index in range(30 - LOCK_FRAME)}
        check_blocks(f"wrap {first_count}", result, line, frame_of, {0}, last_index=20)
        if result is not None:
            expect([index for index, _ in events(result, "taken")] == [20 - LOCK_FRAME],
                   f"wrap {first_count}: switch taken {events(result, 'taken')}")
            expect(not counts_of(result, frame_of, line), f"wrap {first_count}: counts {counts_of(result, frame_of, line)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--group", choices=("all", "slip", "other"), default="all")
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    start = time.time()

    if options.group in ("all", "slip"):
        for code in (T3, T4):
            for dropped in (True, False):
                slip_case(rng, code, dropped, "random bit")
        slip_case(rng, T3, True, "word offset 0")
        slip_case(rng, T3, False, "word offset 511")
        slip_case(rng, T4, True, "word offset 511")
        slip_case(rng, T4, False, "word offset 0")
        unlocked_switch(rng)
    if options.group in ("all", "other"):
        loss_cases(rng)
        switch_cases(rng)
        copy_cases(rng)
        agreement_cases(rng)
        wrap_cases(rng)

    print(f"test_rxline: {len(failures)} failures in {time.time() - start:.1f} s")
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
