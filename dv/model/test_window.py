#!/usr/bin/env python3
# Window decoder and deframer self-test

import argparse
import pathlib
import sys
import time
import traceback

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import channel, frame, gf  # noqa: E402
from plm_model.rxline import receive_line  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.window import DELIVERY_LAG, RxBlock, WindowDecoder  # noqa: E402

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def transmit(code, count, rng, data_words=None):
    """Encoded blocks and the client words of each, every frame full unless data_words says otherwise."""
    encoder = frame.Encoder()
    blocks, payloads = [], []
    previous_words = 0
    for index in range(count):
        used = frame.SLOTS[code] if data_words is None else data_words(index)
        words = [int.from_bytes(rng.bytes(64), "little") for _ in range(used)]
        slot_words = words + [None] * (frame.SLOTS[code] - used)
        fields = FrameFields(frame_count=index, code=code, next_code=code, prev_words=previous_words)
        blocks.append(encoder.encode(fields, slot_words))
        payloads.append(words)
        previous_words = used
    return blocks, payloads


def receive(blocks, code, passes, marked=()):
    decoder = WindowDecoder(passes)
    decoder.push(RxBlock(-1, np.zeros((frame.N, frame.N), dtype=np.uint8), code))
    deliveries = {}
    for index, bits in enumerate(blocks):
        for delivery in decoder.push(RxBlock(index, bits.copy(), code, index in marked)):
            deliveries[delivery.index] = delivery
    return deliveries, decoder.counters


def residual_run(code, ber, blocks_wanted, passes, seed):
    name = "T3" if code == gf.CODE_T3 else "T4"
    rng = np.random.default_rng(seed)
    total = blocks_wanted + DELIVERY_LAG
    start = time.time()
    sent, payloads = transmit(code, total, rng)

    # Impair each block with independent random flips
    received = []
    flips = 0
    for index, block in enumerate(sent):
        bits, positions = channel.random_flips(block.reshape(-1), ber, seed * 100003 + index)
        flips += positions.size
        received.append(bits.reshape(frame.N, frame.N))

    deliveries, counters = receive(received, code, passes)
    residual_bits = 0
    bad_blocks = 0
    short_blocks = 0
    for index in range(blocks_wanted):
        delivery = deliveries.get(index)
        if delivery is None or len(delivery.words) != len(payloads[index]):
            short_blocks += 1
            continue
        bad_blocks += delivery.bad
        for got, want in zip(delivery.words, payloads[index]):
            residual_bits += bin(got ^ want).count("1")
    seconds = time.time() - start
    print(
        f"  {name} BER {ber:.1e} passes {passes}: {blocks_wanted} blocks, {flips} line errors, "
        f"{counters.corr_ones + counters.corr_zeros} corrections, residual bit errors {residual_bits}, "
        f"bad blocks {bad_blocks}, wrong counts {short_blocks}, {seconds:.1f} s",
        flush=True,
    )
    expect(residual_bits == 0 and bad_blocks == 0 and short_blocks == 0, f"{name} at BER {ber:.1e} leaves errors")


def delivery_rules(rng):
    print("delivery: counts, fill, marked blocks and flags", flush=True)
    code = gf.CODE_T4
    used = {0: 5, 1: 0, 2: 412, 3: 100}
    sent, payloads = transmit(code, 14, rng, data_words=lambda index: used.get(index % 4))

    # Clean line without decoding
    deliveries, _ = receive(sent, code, 0)
    for index in range(14 - DELIVERY_LAG):
        delivery = deliveries[index]
        expect(delivery.words == payloads[index] and not delivery.bad, f"clean block {index} not delivered as sent")
    beats = deliveries[3].beats()
    expect([beat[2] for beat in beats].count(1) == 1 and beats[-1][2] == 1, "tlast is not on the last word only")
    expect(deliveries[1].words == [] and not deliveries[1].bad, "a block without data words delivers words")

    # Marked block, its neighbours lose a pair each
    deliveries, _ = receive(sent, code, 5, marked={4})
    expect(deliveries[4].bad and deliveries[4].words == [0] * frame.SLOTS[code], "marked block not zeros and flagged")
    expect(deliveries[3].words == payloads[3] and deliveries[5].words == payloads[5], "neighbours of a marked block")

    # Copies of the next block damaged beyond their CRC
    damaged = [block.copy() for block in sent]
    for copy in range(3):
        damaged[3][0, 64 + 64 * copy + 2] ^= 1
    deliveries, _ = receive(damaged, code, 0)
    expect(deliveries[2].bad and len(deliveries[2].words) == frame.SLOTS[code], "untrusted count is not all slots")
    expect("no trustworthy count" in deliveries[2].reasons, "untrusted count not among the reasons")

    # A single error corrected by the newest pair
    damaged = [block.copy() for block in sent]
    damaged[5][200, 17] ^= 1
    deliveries, counters = receive(damaged, code, 1)
    expect(deliveries[5].words == payloads[5] and not deliveries[5].bad, "single error not corrected with one pass")
    expect(counters.corr_ones + counters.corr_zeros == 1, "correction counters do not show one flip")
    deliveries, _ = receive(damaged, code, 0)
    expect(deliveries[5].bad, "an uncorrected error does not flag its block")


def crossing_rule(rng):
    print("decoding: an inversion in one pair clears a codeword of the next", flush=True)
    code = gf.CODE_T3
    sent, payloads = transmit(code, 12, rng)
    damaged = [block.copy() for block in sent]

    # Row 30 of block 4 carries five errors, which only the column codewords can fix
    damaged[4][30, [3, 50, 97, 150, 400]] ^= 1
    deliveries, counters = receive(damaged, code, 5)
    expect(deliveries[4].words == payloads[4] and not deliveries[4].bad, "five errors in one row not corrected")
    expect(counters.corr_ones + counters.corr_zeros == 5, "five-error row needs exactly five flips")


def late_overhead_rule(rng):
    print("decoding: overhead reads that a later pass changes are counted", flush=True)
    code = gf.CODE_T4
    sent, _ = transmit(code, 14, rng)
    damaged = [block.copy() for block in sent]

    # Break all three copies of block 4, which only the pass of period 10 corrects
    damaged[4][0, [70, 140, 200]] ^= 1
    _, counters = receive(damaged, code, lambda period: 5 if period == 10 else 0)
    expect(counters.overhead_changed == 1 and counters.count_changed == 1,
           f"a vote changed by the pass after its read is counted {counters.overhead_changed} times, "
           f"a count {counters.count_changed} times")
    _, counters = receive(damaged, code, 5)
    expect(counters.overhead_reads > 0 and counters.overhead_changed == 0,
           f"copies corrected before their read are counted {counters.overhead_changed} times "
           f"in {counters.overhead_reads} reads")


def line_flow(rng):
    print("line: lock, marked lock frames and delivery from line words", flush=True)
    code = gf.CODE_T3
    sent, payloads = transmit(code, 14, rng)
    offset = 137
    stream = np.concatenate([rng.integers(0, 2, offset, dtype=np.uint8)] + [block.reshape(-1) for block in sent])
    stream, _ = channel.random_flips(stream, 2.0e-4, 99)
    beats, start = receive_line(channel.stream_to_words(stream))
    expect(start == offset, f"lock found at bit {start}, expected {offset}")
    slots = frame.SLOTS[code]
    expected = []

    # Deliver from the lock block, the third good frame, up to the block that departs
    # while the last partial frame arrives
    lock = 2
    for index in range(lock, 13 - DELIVERY_LAG + 1):
        if index == lock:
            words, bad = [0] * slots, 1
        else:
            # Block 3 keeps the undecoded errors of marked block 2 in its older pair
            words, bad = payloads[index], int(index == lock + 1)
        expected += [(word, bad, int(position == len(words) - 1)) for position, word in enumerate(words)]
    expect(beats == expected, f"line flow delivers {len(beats)} beats that differ from the {len(expected)} expected")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", type=int, default=40)
    parser.add_argument("--passes", type=int, default=5)
    parser.add_argument("--seed", type=int, default=7)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    start = time.time()

    delivery_rules(rng)
    crossing_rule(rng)
    line_flow(rng)
    late_overhead_rule(np.random.default_rng(options.seed + 2))
    print(f"residual errors: {options.blocks} blocks each code", flush=True)
    residual_run(gf.CODE_T3, 2.0e-3, options.blocks, options.passes, options.seed)
    residual_run(gf.CODE_T4, 3.0e-3, options.blocks, options.passes, options.seed + 1)

    print(f"test_window: {len(failures)} failures in {time.time() - start:.1f} s")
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
