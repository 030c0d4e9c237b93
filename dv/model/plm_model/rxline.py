# Receive flow from line words to client words

from dataclasses import dataclass, field

import numpy as np

from . import channel, frame
from .window import RxBlock, WindowDecoder

BLOCK_BITS = frame.N * frame.N
LOCK_FRAMES = 3
AW_MAX_ERRORS = 6


class NotModelled(Exception):
    pass


def _align_errors(stream, offset):
    word = frame.int_to_bits(frame.ALIGN_WORD, frame.AW_BITS)
    return int(np.sum(stream[offset:offset + frame.AW_BITS] != word))


def _valid_copies(stream, offset):
    copies = []
    for index in range(frame.FF_COPIES):
        start = offset + frame.AW_BITS + frame.FF_BITS * index
        value = frame.bits_to_int(stream[start:start + frame.FF_BITS])
        fields, ok = frame.unpack_copy(value)
        if ok:
            copies.append((value, fields))
    return copies


def _good_frame(stream, offset):
    """CRC-valid copies of the frame at offset, or None when it is not a good frame."""
    if offset + BLOCK_BITS > stream.size or _align_errors(stream, offset) > AW_MAX_ERRORS:
        return None
    copies = _valid_copies(stream, offset)
    return copies or None


def align_hits(stream, last_offset):
    """Offsets up to last_offset at which the alignment word matches within the limit."""
    if last_offset < 0:
        return np.zeros(0, dtype=np.int64)
    word = frame.int_to_bits(frame.ALIGN_WORD, frame.AW_BITS).astype(np.int32) * 2 - 1
    signs = stream[:last_offset + frame.AW_BITS].astype(np.int32) * 2 - 1
    agree = np.correlate(signs, word, mode="valid")
    errors = (frame.AW_BITS - agree) // 2
    return np.nonzero(errors <= AW_MAX_ERRORS)[0]


def find_lock(stream):
    """Offset of the first of three good frames with rising counts."""
    for offset in align_hits(stream, stream.size - LOCK_FRAMES * BLOCK_BITS):
        offset = int(offset)
        first = _good_frame(stream, offset)
        if first is None:
            continue
        count = first[0][1].frame_count
        chained = True
        for step in range(1, LOCK_FRAMES):
            later = _good_frame(stream, offset + step * BLOCK_BITS)
            counts = {fields.frame_count for _, fields in later or ()}
            if (count + step) & 0xFFFF not in counts:
                chained = False
                break
        if chained:
            return offset
    return None


class CodeSchedule:
    def __init__(self):
        self.code = None
        self.next_code = None
        self.switch_count = None
        self.disagree = False

    def take(self, frame_count, copies):
        """Code of the block with this count, updating the schedule from its valid copies."""
        if self.switch_count is not None and frame_count == self.switch_count:
            self.code = self.next_code
            self.switch_count = None
        agreeing = len(copies) >= 2 and len({value for value, _ in copies}) == 1
        if self.code is None and copies:
            self._learn(copies[0][1], frame_count)
        elif agreeing and copies[0][1].code != self.code:
            self.disagree = True
            self._learn(copies[0][1], frame_count)
        elif copies and len({value for value, _ in copies}) == 1 and copies[0][1].countdown:
            self._learn(copies[0][1], frame_count)
        return self.code

    def _learn(self, fields, frame_count):
        self.code = fields.code
        if fields.countdown:
            self.next_code = fields.next_code
            self.switch_count = (frame_count + fields.countdown) & 0xFFFF


@dataclass
class RxResult:
    """Deliveries of one receive run, with block 0 the block at which lock was declared."""

    first_good: int
    lock_bit: int
    deliveries: list = field(default_factory=list)
    codes: dict = field(default_factory=dict)
    blocks: int = 0

    def beats(self):
        return [beat for delivery in self.deliveries for beat in delivery.beats()]

    def last_bits(self):
        """Stream bit that carries the last payload bit of every delivered word."""
        bits = []
        for delivery in self.deliveries:
            info = frame.INFO_STREAM[self.codes[delivery.index]]
            base = self.lock_bit + delivery.index * BLOCK_BITS
            for slot in range(len(delivery.words)):
                bits.append(base + int(info[frame.OH_BITS + frame.W * (slot + 1) - 1]))
        return bits


def receive_stream(stream, passes=5):
    """Expected deliveries for a continuous received bit stream, or None without lock.

    The window starts with the block at which lock is declared, the third good frame,
    which is marked. The two frames before it only feed the code schedule.
    passes is RX_PASSES in effect, a number or a function of the period (0 at lock).
    """
    start = find_lock(stream)
    if start is None:
        return None
    lock_bit = start + (LOCK_FRAMES - 1) * BLOCK_BITS
    result = RxResult(start, lock_bit)
    decoder = WindowDecoder(passes)
    schedule = CodeSchedule()

    # Learn the schedule from the frames before lock
    expected_count = None
    for step in range(LOCK_FRAMES - 1):
        copies = _valid_copies(stream, start + step * BLOCK_BITS)
        frame_count = copies[0][1].frame_count if copies else expected_count
        schedule.take(frame_count, copies)
        expected_count = (frame_count + 1) & 0xFFFF

    index = 0
    offset = lock_bit
    bad_run = 0
    while offset + BLOCK_BITS <= stream.size:
        copies = _valid_copies(stream, offset)
        good = bool(copies) and _align_errors(stream, offset) <= AW_MAX_ERRORS
        bad_run = 0 if good else bad_run + 1
        if not good and any(_good_frame(stream, offset + shift) for shift in range(-8, 9) if shift):
            raise NotModelled(f"slip near block {index}")
        if bad_run >= 4:
            raise NotModelled(f"loss of lock at block {index}")
        frame_count = copies[0][1].frame_count if copies else expected_count
        code = schedule.take(frame_count, copies)
        bits = stream[offset:offset + BLOCK_BITS].reshape(frame.N, frame.N).copy()
        result.codes[index] = code
        result.deliveries += decoder.push(RxBlock(index, bits, code, marked=index == 0))
        expected_count = (frame_count + 1) & 0xFFFF
        offset += BLOCK_BITS
        index += 1

    # The block in arrival starts its period, so one more block departs
    result.deliveries += decoder.start_period(index)
    result.blocks = index
    result.counters = decoder.counters
    return result


def receive_line(words, passes=5):
    """Expected (data, tuser, tlast) beats for a continuous line of received words."""
    result = receive_stream(channel.words_to_stream(words), passes)
    if result is None:
        return [], None
    return result.beats(), result.first_good
