# Receive flow from line words to client words

from dataclasses import dataclass, field

import numpy as np

from . import channel, frame
from .window import RxBlock, WindowDecoder

BLOCK_BITS = frame.N * frame.N
LOCK_FRAMES = 3
AW_MAX_ERRORS = 6
SCREEN_BITS = 24
SLIP_MAX = 8
BAD_RUN_MAX = 3
COUNT_MASK = 0xFFFF
DATA_MASK = (1 << frame.CRC_DATA_BITS) - 1
SLIP_SHIFTS = [shift for shift in range(-SLIP_MAX, SLIP_MAX + 1) if shift]

GOOD = "good"
SLIP = "slip"
BAD = "bad"
LOCK = "lock"


def _align_errors(stream, offset):
    word = frame.int_to_bits(frame.ALIGN_WORD, frame.AW_BITS)
    return int(np.sum(stream[offset:offset + frame.AW_BITS] != word))


def align_hits(stream, last_offset):
    """Offsets up to last_offset at which the alignment word matches within the limit."""
    if last_offset < 0:
        return np.zeros(0, dtype=np.int64)
    word = frame.int_to_bits(frame.ALIGN_WORD, frame.AW_BITS)
    count = last_offset + 1

    # Screen on the first bits of the word, then count the rest at the survivors only
    errors = np.zeros(count, dtype=np.uint8)
    for bit in range(SCREEN_BITS):
        errors += stream[bit:bit + count] ^ word[bit]
    candidates = np.nonzero(errors <= AW_MAX_ERRORS)[0]
    errors = errors[candidates]
    for bit in range(SCREEN_BITS, frame.AW_BITS):
        errors += stream[candidates + bit] ^ word[bit]
    return candidates[errors <= AW_MAX_ERRORS]


def voted_copy(copies):
    """Voted copy of a frame from its (value, fields, crc_ok) copies, and whether it is agreed."""
    for first, second in ((0, 1), (0, 2), (1, 2)):
        if copies[first][2] and copies[second][2] and \
                copies[first][0] & DATA_MASK == copies[second][0] & DATA_MASK:
            return copies[first][1], True
    for _, fields, ok in copies:
        if ok:
            return fields, False
    return None, False


@dataclass
class FrameView:
    """What the receiver sees of the frame overhead at one offset."""

    offset: int
    hit: bool
    copies: list
    voted: frame.FrameFields = None
    agreed: bool = False

    @property
    def good(self):
        return self.hit and self.voted is not None

    def counts(self):
        return {fields.frame_count for _, fields, ok in self.copies if ok}


def view_frame(stream, offset):
    """Overhead of the frame at offset, or None when the stream ends before it."""
    if offset < 0 or offset + frame.OH_BITS > stream.size:
        return None
    copies = []
    for index in range(frame.FF_COPIES):
        start = offset + frame.AW_BITS + frame.FF_BITS * index
        value = frame.bits_to_int(stream[start:start + frame.FF_BITS])
        fields, ok = frame.unpack_copy(value)
        copies.append((value, fields, ok))
    voted, agreed = voted_copy(copies)
    return FrameView(offset, _align_errors(stream, offset) <= AW_MAX_ERRORS, copies, voted, agreed)


class CodeSchedule:
    """Current code, next code, announced switch and switch frame count of the receiver."""

    def __init__(self):
        self.code = None
        self.next_code = None
        self.announced = False
        self.switch_count = 0
        self.disagree = False
        self.events = []

    def load(self, fields):
        self.code = fields.code
        self.next_code = fields.next_code
        self.announced = fields.countdown != 0
        self.switch_count = (fields.frame_count + fields.countdown) & COUNT_MASK

    def drop(self):
        self.announced = False

    def expected(self, frame_count):
        """Scheduled code and the expected (code, next_code, countdown) of a block."""
        at_switch = self.announced and frame_count == self.switch_count
        scheduled = self.next_code if at_switch else self.code
        if self.announced and not at_switch:
            return scheduled, (scheduled, self.next_code, (self.switch_count - frame_count) & COUNT_MASK)
        return scheduled, (scheduled, scheduled, 0)

    def judge(self, index, frame_count, voted, agreed):
        """Code of a block taken after lock, updating the schedule."""
        scheduled, fields = self.expected(frame_count)
        if voted is not None and agreed and (voted.code, voted.next_code, voted.countdown) != fields:
            # Announcement of a new switch
            if not self.announced and voted.code == scheduled and voted.countdown:
                self.next_code = voted.next_code
                self.switch_count = (frame_count + voted.countdown) & COUNT_MASK
                self.announced = True
                self.events.append((index, f"switch to T{3 + voted.next_code} announced for frame "
                                           f"{self.switch_count}"))
                return scheduled

            # Two agreeing copies override the schedule
            self.load(voted)
            self.disagree = True
            self.events.append((index, f"schedule overridden by frame {voted.frame_count}, code "
                                       f"T{3 + voted.code}"))
            return voted.code

        if self.announced and frame_count == self.switch_count:
            self.announced = False
            self.events.append((index, f"switch to T{3 + scheduled} taken at frame {frame_count}"))
        self.code = scheduled
        return scheduled


@dataclass
class BlockTake:
    """A block the receiver takes: its number, start bit, code and how its frame was judged."""

    index: int
    start: int
    code: int
    kind: str
    frame_count: int


@dataclass
class Flush:
    """Every block whose delivery has not started when this period begins is marked."""

    period: int


@dataclass
class Framing:
    """Framer decisions on one received stream, independent of decoding."""

    first_good: int
    steps: list = field(default_factory=list)
    events: list = field(default_factory=list)
    slips: int = 0

    def takes(self):
        return [step for step in self.steps if isinstance(step, BlockTake)]


def find_lock(stream, first_word=0, hits=None):
    """Offset of the first of three good frames with rising voted counts and an agreed third, from a line word on.

    A run whose third frame is not agreed goes on, which is the run one frame later, so the
    runs are tried at every hit in order.
    """
    if hits is None:
        hits = align_hits(stream, stream.size - frame.OH_BITS)
    for offset in hits[np.searchsorted(hits, first_word * frame.W):]:
        offset = int(offset)
        if view_frame(stream, offset + (LOCK_FRAMES - 1) * BLOCK_BITS) is None:
            return None
        chained = True
        for step in range(LOCK_FRAMES):
            view = view_frame(stream, offset + step * BLOCK_BITS)
            if not view.good:
                chained = False
                break
            if step == 0:
                count = view.voted.frame_count
            elif view.voted.frame_count != (count + step) & COUNT_MASK:
                chained = False
                break
        if chained and view.agreed:
            return offset
    return None


def decide(stream, expected_offset, expected_count):
    """(kind, start, view) of the frame at the expected offset, or None when the stream ends first."""
    view = view_frame(stream, expected_offset)
    if view is None:
        return None
    if view.good:
        return GOOD, expected_offset, view
    if not view.hit:
        if view_frame(stream, expected_offset + SLIP_MAX) is None:
            return None
        for shift in SLIP_SHIFTS:
            moved = view_frame(stream, expected_offset + shift)
            if moved is not None and moved.hit and expected_count in moved.counts():
                return SLIP, expected_offset + shift, moved
    return BAD, expected_offset, view


def frame_stream(stream):
    """Lock, per-frame decisions, loss and relock on a stream of whole valid line words."""
    hits = align_hits(stream, stream.size - frame.OH_BITS)
    first = find_lock(stream, 0, hits)
    framing = Framing(first)
    schedule = CodeSchedule()
    index = 0
    while first is not None:
        # Lock block, the third frame of the run
        start = first + (LOCK_FRAMES - 1) * BLOCK_BITS
        lock = view_frame(stream, start)
        schedule.load(lock.voted)
        framing.steps.append(BlockTake(index, start, lock.voted.code, LOCK, lock.voted.frame_count))
        framing.events.append((index, f"lock at bit {start} (word {start // frame.W}), frame "
                                      f"{lock.voted.frame_count}, code T{3 + lock.voted.code}"))
        expected_count = (lock.voted.frame_count + 1) & COUNT_MASK
        expected_offset = start + BLOCK_BITS
        index += 1
        bad_run = 0
        first = None

        while True:
            decision = decide(stream, expected_offset, expected_count)
            if decision is None:
                break
            kind, start, view = decision

            # Fourth bad frame in a row
            if kind == BAD and bad_run == BAD_RUN_MAX:
                framing.steps.append(Flush(index))
                schedule.drop()
                framing.events.append((index, f"loss of lock at expected bit {expected_offset} "
                                              f"(word {expected_offset // frame.W})"))
                first = find_lock(stream, expected_offset // frame.W + 1, hits)
                break

            if kind == SLIP:
                framing.steps.append(Flush(index))
                framing.slips += 1
                framing.events.append((index, f"slip by {start - expected_offset:+d} bits to bit {start} "
                                              f"(word {start // frame.W})"))
                frame_count = expected_count
            elif kind == GOOD and view.agreed:
                frame_count = view.voted.frame_count
            else:
                frame_count = expected_count
            bad_run = bad_run + 1 if kind == BAD else 0

            if kind == BAD:
                code = schedule.judge(index, frame_count, None, False)
            else:
                code = schedule.judge(index, frame_count, view.voted, view.agreed)
            framing.steps.append(BlockTake(index, start, code, kind, frame_count))
            expected_count = (frame_count + 1) & COUNT_MASK
            expected_offset = start + BLOCK_BITS
            index += 1

    framing.events += schedule.events
    framing.events.sort(key=lambda event: event[0])
    return framing


@dataclass
class RxResult:
    """Deliveries of one receive run, with block 0 the block at which lock was first declared."""

    first_good: int
    lock_bit: int
    framing: Framing = None
    deliveries: list = field(default_factory=list)
    codes: dict = field(default_factory=dict)
    starts: dict = field(default_factory=dict)
    marked: set = field(default_factory=set)
    good_frames: set = field(default_factory=set)
    blocks: int = 0
    whole_blocks: int = 0
    issue_counts: list = field(default_factory=list)

    def beats(self):
        return [beat for delivery in self.deliveries for beat in delivery.beats()]

    def last_bits(self):
        """Stream bit that carries the last payload bit of every delivered word."""
        bits = []
        for delivery in self.deliveries:
            info = frame.INFO_STREAM[self.codes[delivery.index]]
            base = self.starts[delivery.index]
            for slot in range(len(delivery.words)):
                bits.append(base + int(info[frame.OH_BITS + frame.W * (slot + 1) - 1]))
        return bits


def _block_bits(stream, start):
    bits = np.zeros(BLOCK_BITS, dtype=np.uint8)
    part = stream[start:start + BLOCK_BITS]
    bits[:part.size] = part
    return bits.reshape(frame.N, frame.N)


def receive_stream(stream, passes=5, framing=None, issued=None):
    """Expected deliveries for a received bit stream of whole valid line words, or None without lock.

    The lock block is marked, and the two frames before it are neither delivered nor used.
    passes is RX_PASSES in effect, a number or a function of the block period. issued, when
    given, names the groups that the pass of a period issued, see WindowDecoder.
    """
    if framing is None:
        framing = frame_stream(stream)
    if framing.first_good is None:
        return None
    takes = framing.takes()
    result = RxResult(framing.first_good, takes[0].start, framing)
    decoder = WindowDecoder(passes, issued)
    for step in framing.steps:
        if isinstance(step, Flush):
            result.marked.update(decoder.flush(step.period))
            continue
        result.codes[step.index] = step.code
        result.starts[step.index] = step.start
        marked = step.kind in (LOCK, SLIP)
        if marked:
            result.marked.add(step.index)
        if step.kind == GOOD:
            result.good_frames.add(step.index)
        block = RxBlock(step.index, _block_bits(stream, step.start), step.code, marked)
        result.deliveries += decoder.push(block)
        if step.start + BLOCK_BITS <= stream.size:
            result.whole_blocks = step.index + 1
        result.blocks = step.index + 1

    decoder.counters.slips = framing.slips
    result.counters = decoder.counters
    result.issue_counts = decoder.issue_counts
    return result


def receive_line(words, passes=5):
    """Expected (data, tuser, tlast) beats for a line of received words."""
    result = receive_stream(channel.words_to_stream(words), passes)
    if result is None:
        return [], None
    return result.beats(), result.first_good
