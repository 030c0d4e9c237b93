# Receive line generator

from dataclasses import dataclass

import numpy as np

from . import channel, frame
from .frame import FrameFields

COUNT_MASK = 0xFFFF


def switch_fields(first_count, frames, first_code, switch=None):
    """Fields a transmitter sends from a start count on, wrapping at 2^16.

    switch is None or (announce_index, switch_index), frame indices counted from the first
    frame: the frames from announce_index on carry the countdown, and the frame at
    switch_index is the first one in the other code.
    """
    fields = []
    for index in range(frames):
        code = first_code
        if switch is not None and index >= switch[1]:
            code = 1 - first_code
        item = FrameFields(frame_count=(first_count + index) & COUNT_MASK, code=code, next_code=code)
        if switch is not None and switch[0] <= index < switch[1]:
            item.next_code = 1 - first_code
            item.countdown = switch[1] - index
        fields.append(item)
    return fields


def random_words(rng, count):
    raw = rng.integers(0, 256, (count, frame.W // 8), dtype=np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in raw]


@dataclass
class Line:
    """Frames as sent, and the received bit stream cut to whole line words."""

    fields: list
    codes: list
    payloads: list
    offset: int
    stream: np.ndarray
    flipped: int = 0

    def words(self):
        return channel.stream_to_words(self.stream)

    def frame_start(self, index):
        return self.offset + index * frame.N * frame.N


def encode_frames(fields, rng, full=False):
    """Blocks and client words of the frames, each frame carrying between half and all of its
    slots unless full is set. prev_words is filled in from the frame before, and the first
    frame sends 0.
    """
    encoder = frame.Encoder()
    payloads = []
    blocks = []
    previous_words = 0
    for item in fields:
        slots = frame.SLOTS[item.code]
        used = slots if full else int(rng.integers(slots // 2, slots + 1))
        words = random_words(rng, used)
        item.prev_words = previous_words
        blocks.append(encoder.encode(item, words + [None] * (slots - used)))
        payloads.append(words)
        previous_words = used
    return blocks, payloads


def blocks_stream(blocks, rng, offset):
    """The blocks in line order after offset random bits."""
    head = rng.integers(0, 2, offset, dtype=np.uint8)
    return np.concatenate([head] + [block.reshape(-1) for block in blocks])


def build_line(fields, rng, offset=0, ber=0.0, full=False):
    """Encode the frames with random client words, after offset random bits, with random bit errors."""
    blocks, payloads = encode_frames(fields, rng, full)

    # Prepend the offset bits and cut the tail to whole words
    stream = blocks_stream(blocks, rng, offset)
    stream = stream[:stream.size // frame.W * frame.W]
    flipped = 0
    if ber > 0.0:
        stream, positions = channel.random_flips(stream, ber, int(rng.integers(0, 1 << 31)))
        flipped = positions.size
    return Line(fields, [item.code for item in fields], payloads, offset, stream, flipped)


def write_hex(path, words):
    """One line word a line, 128 hex digits, bit 0 of the word in the last digit."""
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{word:0128x}\n")
