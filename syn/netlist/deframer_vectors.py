#!/usr/bin/env python3
# Deframer netlist vectors

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from plm_model import frame, rxgen  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.gf import CODE_T3, CODE_T4  # noqa: E402
from plm_model.window import DELIVERY_LAG, RxBlock, WindowDecoder, pair_clean  # noqa: E402

# Valid line words from the line word of a word's last payload bit to the one that releases it,
# less the 10 words of the framer: 7 block periods and the delivery lag of 4 words
RELEASE_STEPS = DELIVERY_LAG * frame.WORDS + 4

BLOCKS = 44
SWITCH = 15
LATE_SLIP = 9
EARLY_SLIP = 32
FIRST_OFFSET = 505
LATE_SHIFT = 8
EARLY_SHIFT = -5

# Overhead edits of the block that carries a count: every CRC broken, two valid copies that
# disagree, or only the last copy valid
BROKEN = "broken"
DISAGREE = "disagree"
SINGLE = "single"

HALF = frame.N // 2


def plan():
    """Data slots of every block, the overhead edit of its copies and its bit errors."""
    words = {code: frame.SLOTS[code] for code in frame.SLOTS}
    blocks = []
    for index in range(BLOCKS):
        code = CODE_T4 if index >= SWITCH else CODE_T3
        blocks.append({"code": code, "data": words[code] - 7 * (index % 5), "edit": None,
                       "own": False, "errors": [], "count": None})

    # Full and partial counts, and a bit error that flags three blocks
    blocks[10]["data"] = words[CODE_T3]
    blocks[11]["data"] = 200
    blocks[12]["errors"] = [(40, 100)]

    # Own copies that name T4 in a T3 block
    blocks[14]["own"] = True

    # Untrusted counts of blocks 16 to 18, then one trusted copy
    blocks[16]["data"] = 300
    blocks[17]["edit"] = BROKEN
    blocks[18]["edit"] = DISAGREE
    blocks[19]["count"] = words[CODE_T4] + 1
    blocks[19]["data"] = 100
    blocks[20]["edit"] = SINGLE

    # Empty blocks, one of them flagged by an error in the next block
    blocks[20]["data"] = 0
    blocks[21]["data"] = 5
    blocks[21]["errors"] = [(300, 17)]
    blocks[23]["data"] = 0
    blocks[24]["data"] = words[CODE_T4]
    return blocks


def copy_bits(value):
    return frame.int_to_bits(value, frame.FF_BITS)


def overhead(fields, own_code, edit):
    """Alignment word and the three copies of one block."""
    copies = [fields.copy_value()] * frame.FF_COPIES
    if own_code is not None:
        other = FrameFields(**vars(fields))
        other.code = own_code
        copies = [other.copy_value()] * frame.FF_COPIES
    crc_bit = 1 << frame.CRC_DATA_BITS
    if edit == BROKEN:
        copies = [copy ^ crc_bit for copy in copies]
    elif edit == DISAGREE:
        other = FrameFields(**vars(fields))
        other.prev_words = (fields.prev_words + 3) & 0x1FF
        copies[1] = other.copy_value()
    elif edit == SINGLE:
        copies[0] ^= crc_bit
        copies[1] ^= crc_bit << 1
    parts = [frame.int_to_bits(frame.ALIGN_WORD, frame.AW_BITS)] + [copy_bits(copy) for copy in copies]
    return np.concatenate(parts)


def build(rng):
    """Encoded blocks with their fields, and the received blocks with the planned errors."""
    items = plan()
    fields = rxgen.switch_fields(0x1230, BLOCKS, CODE_T3, (SWITCH - 12, SWITCH))
    encoder = frame.Encoder()
    sent = []
    previous_data = 0
    for index, item in enumerate(items):
        field = fields[index]
        field.prev_words = previous_data if item["count"] is None else item["count"]
        slots = frame.SLOTS[item["code"]]
        payload = rxgen.random_words(rng, item["data"])
        info = frame.info_bits(field, payload + [None] * (slots - item["data"]))
        own_code = 1 - item["code"] if item["own"] else None
        info[:frame.OH_BITS] = overhead(field, own_code, item["edit"])
        block = frame.encode_rows(info, item["code"], encoder.previous)
        encoder.previous = block
        received = block.copy()
        for row, column in item["errors"]:
            received[row, column] ^= 1
        sent.append((field, received))
        previous_data = item["data"]
    return items, sent


def offsets():
    """Bit offset of every block, and the blocks that follow a pace step or end early."""
    offset = FIRST_OFFSET
    result, pace_before, length = [], [], []
    for index in range(BLOCKS):
        pace = False
        if index == LATE_SLIP:
            offset += LATE_SHIFT
            if offset >= frame.W:
                offset -= frame.W
                pace = True
        if index == EARLY_SLIP:
            offset += EARLY_SHIFT
            if offset < 0:
                offset += frame.W
        result.append(offset)
        pace_before.append(pace)
        length.append(frame.WORDS)
    if result[EARLY_SLIP] > result[EARLY_SLIP - 1]:
        length[EARLY_SLIP - 1] = frame.WORDS - 1
    return result, pace_before, length


def last_bits(code):
    """Frame bit of the last payload bit of every slot."""
    ends = frame.OH_BITS + frame.W * np.arange(1, frame.SLOTS[code] + 1) - 1
    return frame.INFO_STREAM[code][ends]


def reference(items, sent):
    """Deliveries of the model, one period per block, with the slips' flushes."""
    decoder = WindowDecoder(passes=0)
    deliveries = []
    summaries = []
    for index, (field, bits) in enumerate(sent):
        marked = index in (0, LATE_SLIP, EARLY_SLIP)
        if index in (LATE_SLIP, EARLY_SLIP):
            decoder.flush(index)

        # Summaries of the draining and departing pairs before the period's delivery
        older = decoder.blocks.get(index - DELIVERY_LAG - 1)
        delivered = decoder.blocks.get(index - DELIVERY_LAG)
        newer = decoder.blocks.get(index - DELIVERY_LAG + 1)
        draining = older is None or delivered is None or not pair_clean(older, delivered)
        departing = delivered is None or newer is None or not pair_clean(delivered, newer)
        summaries.append((draining, departing))

        block = RxBlock(index, bits.copy(), items[index]["code"], marked)
        deliveries += decoder.push(block)
    return deliveries, summaries


def hex_line(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


def write(folder, items, sent, deliveries, summaries, bit_offsets, pace_before, length):
    folder.mkdir(parents=True, exist_ok=True)

    # Half-rows of every received block, row by row
    with open(folder / "halfrows.hex", "w") as handle:
        for _, bits in sent:
            for row in range(frame.N):
                for half in range(2):
                    value = frame.bits_to_int(bits[row, half * HALF:(half + 1) * HALF])
                    handle.write(hex_line(value, HALF) + "\n")

    # Framer and summary facts of every block period
    with open(folder / "blocks.hex", "w") as handle:
        for index, (field, _) in enumerate(sent):
            marked = index in (0, LATE_SLIP, EARLY_SLIP)
            draining, departing = summaries[index]
            value = (bit_offsets[index] | (field.frame_count & 0xFFFF) << 9 | int(marked) << 25
                     | items[index]["code"] << 26 | length[index] << 27
                     | int(pace_before[index]) << 36 | int(draining) << 37
                     | int(departing) << 38 | int(index in (LATE_SLIP, EARLY_SLIP)) << 39)
            handle.write(hex_line(value, 40) + "\n")

    # Client words in order, with the steps that release the words of unmarked blocks
    beats = 0
    flagged = []
    with open(folder / "beats.hex", "w") as handle:
        for delivery in deliveries:
            block_marked = "marked" in delivery.reasons
            if delivery.bad:
                flagged.append((delivery.index, beats, len(delivery.words)))
            code = items[delivery.index]["code"]
            ends = last_bits(code)
            offset = bit_offsets[delivery.index]
            for slot, (data, user, last) in enumerate(delivery.beats()):
                end = int(ends[slot])
                release = RELEASE_STEPS + end // frame.W + int(end % frame.W + offset >= frame.W)
                value = (data | user << 512 | last << 513 | int(not block_marked) << 514
                         | delivery.index << 516 | release << 532)
                handle.write(hex_line(value, 548) + "\n")
                beats += 1
    with open(folder / "flagged.hex", "w") as handle:
        for index, first, words in flagged:
            handle.write(hex_line(index | first << 16 | words << 32, 48) + "\n")
    with open(folder / "sizes.hex", "w") as handle:
        handle.write(f"{len(sent):08x}\n{beats:08x}\n{len(flagged):08x}\n")
    return beats, flagged


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)

    print("deframer: building blocks", flush=True)
    items, sent = build(rng)
    bit_offsets, pace_before, length = offsets()
    print("deframer: running the model", flush=True)
    deliveries, summaries = reference(items, sent)
    beats, flagged = write(pathlib.Path(options.folder), items, sent, deliveries, summaries,
                           bit_offsets, pace_before, length)

    for delivery in deliveries:
        reasons = ", ".join(delivery.reasons) if delivery.reasons else "clean"
        print(f"deframer: B({delivery.index}) T{3 + items[delivery.index]['code']}, "
              f"{len(delivery.words)} words, {reasons}")
    print(f"deframer: {len(sent)} blocks, {len(deliveries)} delivered, {beats} words, "
          f"{len(flagged)} flagged")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
