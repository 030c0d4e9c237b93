# Receive framer frame builder and reference

import numpy as np

N = 480
WORD = 512
FRAME_WORDS = N * N // WORD
FRAME_BITS = N * N
ALIGN_WORD = 0x00004283E19A7FFF
AW_BITS = 64
COPY_BITS = 64
COPIES = 3
OVERHEAD_BITS = AW_BITS + COPIES * COPY_BITS
AW_MAX_ERRORS = 6
CRC_POLY = 0x3D65
CRC_INIT = 0xFFFF
CRC_DATA_BITS = 48
COUNT_MOD = 1 << 16
LOCK_FRAMES = 3
LOSS_FRAMES = 4
SLIP_RANGE = 8
LATENCY_WORDS = 10
TAIL_STEPS = 8
T3, T4 = 0, 1
INFO_BITS = {T3: 450, T4: 440}
MAX_SLOTS = 421


def crc16(fields):
    crc = CRC_INIT
    for index in range(CRC_DATA_BITS):
        feedback = ((crc >> 15) & 1) ^ ((fields >> index) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def pack_fields(count, code, next_code, countdown, prev_words=0):
    return ((count % COUNT_MOD) | (code << 16) | (next_code << 17) | (countdown << 18)
            | (prev_words << 28))


def make_copy(count, code, next_code=None, countdown=0, prev_words=0):
    if next_code is None:
        next_code = code
    fields = pack_fields(count, code, next_code, countdown, prev_words)
    return fields | (crc16(fields) << CRC_DATA_BITS)


def copy_passes(copy):
    fields = copy & ((1 << CRC_DATA_BITS) - 1)
    return crc16(fields) == copy >> CRC_DATA_BITS


def copy_fields(copy):
    return {
        "count": copy & 0xFFFF,
        "code": (copy >> 16) & 1,
        "next_code": (copy >> 17) & 1,
        "countdown": (copy >> 18) & 0x3FF,
    }


def int_to_bits(value, width):
    return np.array([(value >> index) & 1 for index in range(width)], dtype=np.uint8)


def bits_to_int(bits):
    pad = (-len(bits)) % 8
    padded = np.concatenate([np.asarray(bits, dtype=np.uint8), np.zeros(pad, dtype=np.uint8)])
    return int.from_bytes(np.packbits(padded[::-1]).tobytes(), "big")


def info_positions(code):
    # Stream positions of the information bits, in sending order
    columns = np.arange(INFO_BITS[code])
    rows = np.arange(N)[:, None] * N
    return (rows + columns[None, :]).reshape(-1)


def build_frame(rng, count, code, next_code=None, countdown=0, copies=None, payload="random"):
    """One frame of stream bits. Parity columns carry random bits, which the framer ignores."""
    bits = rng.integers(0, 2, FRAME_BITS, dtype=np.uint8)
    if copies is None:
        prev_words = int(rng.integers(0, MAX_SLOTS + 1))
        copies = [make_copy(count, code, next_code, countdown, prev_words)] * COPIES
    overhead = int_to_bits(ALIGN_WORD, AW_BITS)
    for copy in copies:
        overhead = np.concatenate([overhead, int_to_bits(copy, COPY_BITS)])
    positions = info_positions(code)
    if payload == "align":
        # Client words made of alignment words, first one at the payload start
        payload_bits = len(positions) - OVERHEAD_BITS
        pattern = np.tile(int_to_bits(ALIGN_WORD, AW_BITS), payload_bits // AW_BITS + 1)
        bits[positions[OVERHEAD_BITS:]] = pattern[:payload_bits]
    bits[positions[:OVERHEAD_BITS]] = overhead
    return bits


def broken_copy(rng, copy):
    # Flip one CRC bit, so the copy fails
    return copy ^ (1 << (CRC_DATA_BITS + int(rng.integers(0, 16))))


class Stream:
    def __init__(self, rng, offset):
        self.rng = rng
        self.parts = [rng.integers(0, 2, offset, dtype=np.uint8)]
        self.starts = []
        self.length = offset

    def add(self, frame):
        self.starts.append(self.length)
        self.parts.append(frame)
        self.length += len(frame)

    def bits(self):
        return np.concatenate(self.parts)


def drop_bits(bits, position, count):
    return np.concatenate([bits[:position], bits[position + count:]])


def insert_bits(rng, bits, position, count):
    extra = rng.integers(0, 2, count, dtype=np.uint8)
    return np.concatenate([bits[:position], extra, bits[position:]])


def add_errors(rng, bits, rate):
    flips = rng.random(len(bits)) < rate
    return bits ^ flips.astype(np.uint8), int(flips.sum())


def to_words(rng, bits):
    pad = (-len(bits)) % WORD
    bits = np.concatenate([bits, rng.integers(0, 2, pad, dtype=np.uint8)])
    words = [bits_to_int(bits[start:start + WORD]) for start in range(0, len(bits), WORD)]
    return bits, words


class Hit:
    def __init__(self, position, bits):
        self.position = position
        copies = [bits_to_int(bits[position + AW_BITS + index * COPY_BITS:
                                   position + AW_BITS + (index + 1) * COPY_BITS])
                  for index in range(COPIES)]
        self.passes = [copy_passes(copy) for copy in copies]
        self.fields = [copy & ((1 << CRC_DATA_BITS) - 1) for copy in copies]
        self.copies = copies
        self.good = any(self.passes)
        pairs = [(0, 1), (0, 2), (1, 2)]
        agree = [self.passes[a] and self.passes[b] and self.fields[a] == self.fields[b]
                 for a, b in pairs]
        self.agreed = any(agree)
        if agree[0] or agree[1]:
            chosen = 0
        elif agree[2]:
            chosen = 1
        elif self.passes[0]:
            chosen = 0
        elif self.passes[1]:
            chosen = 1
        else:
            chosen = 2
        self.voted = copy_fields(copies[chosen])

    def carries(self, count):
        return any(passes and copy_fields(copy)["count"] == count
                   for passes, copy in zip(self.passes, self.copies))


def find_hits(bits):
    usable = len(bits) - OVERHEAD_BITS + 1
    aw = int_to_bits(ALIGN_WORD, AW_BITS)
    mismatches = np.zeros(usable, dtype=np.int32)
    for index in range(AW_BITS):
        mismatches += bits[index:index + usable] ^ aw[index]
    return {int(p): Hit(int(p), bits) for p in np.nonzero(mismatches <= AW_MAX_ERRORS)[0]}


class Schedule:
    def __init__(self):
        self.current = T3
        self.next = T3
        self.pending = False
        self.switch_at = 0

    def take(self, first, good, agreed, voted, count):
        """Returns the block code and whether the copies overrode the schedule."""
        countdown = voted["countdown"] if voted else 0
        announced_at = (count + countdown) % COUNT_MOD
        copy_switch_at = (voted["count"] + countdown) % COUNT_MOD if voted else 0
        if first:
            self.current = voted["code"]
            self.next = voted["next_code"]
            self.pending = countdown != 0
            self.switch_at = copy_switch_at
            return self.current, False
        at_switch = self.pending and count == self.switch_at
        scheduled = self.next if at_switch else self.current
        ahead = self.pending and not at_switch
        expect_next = self.next if ahead else scheduled
        expect_countdown = (self.switch_at - count) % COUNT_MOD if ahead else 0
        if good and agreed:
            match = (voted["code"] == scheduled and voted["next_code"] == expect_next
                     and voted["countdown"] == expect_countdown)
            if not match and not self.pending and voted["code"] == scheduled and countdown != 0:
                self.current = scheduled
                self.next = voted["next_code"]
                self.pending = True
                self.switch_at = announced_at
                return scheduled, False
            if not match:
                self.current = voted["code"]
                self.next = voted["next_code"]
                self.pending = countdown != 0
                self.switch_at = copy_switch_at
                return self.current, True
        self.current = scheduled
        if at_switch:
            self.pending = False
        return scheduled, False


def reference(bits, word_count):
    """Blocks and events the framer must produce for a received stream.

    A frame is judged only when its decision falls inside the stimulus, that
    is when its frame word plus eight is below word_count. A "pace" event names
    a line word that steps delivery without an aligned word: the word between
    a block and a slip block that starts one word late, and the words of the
    tail after a loss of lock."""
    hits = find_hits(bits)
    last_frame_word = word_count - 8
    ordered = sorted(hits)
    schedule = Schedule()
    blocks = []
    events = []
    states = []
    hunt_from = 0
    runs = {}
    locked = False
    cursor = 0
    while True:
        if not locked:
            lock_at = None
            while cursor < len(ordered):
                position = ordered[cursor]
                cursor += 1
                word = position // WORD
                if word > last_frame_word:
                    break
                hit = hits[position]
                if word < hunt_from or not hit.good:
                    continue
                count = hit.voted["count"]
                before = runs.get(position - FRAME_BITS)
                run = before[1] + 1 if before and count == (before[0] + 1) % COUNT_MOD else 1
                runs[position] = (count, run)
                if run >= LOCK_FRAMES:
                    lock_at = position
                    break
            if lock_at is None:
                break
            hit = hits[lock_at]
            locked = True
            bad = 0
            count = hit.voted["count"]
            code, disagree = schedule.take(True, True, hit.agreed, hit.voted, count)
            events.append(("lock", lock_at // WORD))
            blocks.append(dict(start=lock_at, frame_word=lock_at // WORD, count=count, code=code,
                               marked=1, disagree=0, switch_seen=schedule.pending))
            expect = (count + 1) % COUNT_MOD
            expected_at = lock_at + FRAME_BITS
            continue

        frame_word = expected_at // WORD
        if frame_word > last_frame_word:
            break
        hit = hits.get(expected_at)
        near = [hits[p] for p in range(expected_at - SLIP_RANGE, expected_at + SLIP_RANGE + 1)
                if p != expected_at and p in hits and hits[p].carries(expect)]
        assert len(near) <= 1
        if hit is not None and hit.good:
            count = hit.voted["count"]
            code, disagree = schedule.take(False, True, hit.agreed, hit.voted, count)
            blocks.append(dict(start=expected_at, frame_word=frame_word, count=count, code=code,
                               marked=0, disagree=int(disagree), switch_seen=schedule.pending))
            if disagree:
                events.append(("disagree", frame_word))
            bad = 0
            expect = (count + 1) % COUNT_MOD
            expected_at += FRAME_BITS
        elif hit is None and near:
            target = near[0]
            code, disagree = schedule.take(False, True, target.agreed, target.voted, expect)
            events.append(("slip", frame_word))
            if target.position // WORD == frame_word + 1:
                events.append(("pace", frame_word))
            blocks.append(dict(start=target.position, frame_word=frame_word, count=expect, code=code,
                               marked=1, disagree=int(disagree), switch_seen=schedule.pending))
            if disagree:
                events.append(("disagree", frame_word))
            bad = 0
            expect = (expect + 1) % COUNT_MOD
            expected_at = target.position + FRAME_BITS
        elif bad == LOSS_FRAMES - 1:
            locked = False
            schedule.pending = False
            events.append(("loss", frame_word))
            events += [("pace", frame_word + step) for step in range(TAIL_STEPS)]
            states.append((frame_word, schedule.current, False))
            hunt_from = frame_word + 1
            runs = {}
            cursor = 0
            while cursor < len(ordered) and ordered[cursor] // WORD < hunt_from:
                cursor += 1
        else:
            code, disagree = schedule.take(False, False, False, None, expect)
            blocks.append(dict(start=expected_at, frame_word=frame_word, count=expect, code=code,
                               marked=0, disagree=0, switch_seen=schedule.pending))
            bad += 1
            expect = (expect + 1) % COUNT_MOD
            expected_at += FRAME_BITS
    for block in blocks:
        states.append((block["frame_word"], block["code"], block["switch_seen"]))
    states.sort(key=lambda state: state[0])
    return blocks, events, states


def expected_words(blocks, bits):
    """Aligned output words as (source word, index, value, block)."""
    words = []
    for number, block in enumerate(blocks):
        first = block["start"] // WORD
        end = first + FRAME_WORDS
        if number + 1 < len(blocks):
            end = min(end, blocks[number + 1]["start"] // WORD)
        for index in range(end - first):
            start = block["start"] + index * WORD
            value = bits_to_int(bits[start:start + WORD]) if start + WORD <= len(bits) else None
            words.append((first + index, index, value, block))
    return words
