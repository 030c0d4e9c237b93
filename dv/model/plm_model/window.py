# Six-block window decoder and deframer

from dataclasses import dataclass, field

import numpy as np

from . import frame, gf

WINDOW_BLOCKS = 6
WINDOW_PAIRS = WINDOW_BLOCKS - 1
DELIVERY_LAG = WINDOW_BLOCKS + 1
GROUP = 8
PAIR_GROUPS = frame.N // GROUP


@dataclass
class RxBlock:
    index: int
    bits: np.ndarray
    code: int
    marked: bool = False


@dataclass
class Delivery:
    index: int
    words: list
    bad: bool
    count: int
    reasons: list = field(default_factory=list)

    def beats(self):
        """(data, tuser, tlast) of every client word of the block."""
        last = len(self.words) - 1
        return [(word, int(self.bad), int(position == last)) for position, word in enumerate(self.words)]


@dataclass
class Counters:
    corr_ones: int = 0
    corr_zeros: int = 0
    failed_cw: int = 0
    bad_blocks: int = 0
    slips: int = 0
    overhead_reads: int = 0
    overhead_changed: int = 0
    count_changed: int = 0


def pair_syndromes(older, newer):
    return gf.syndromes(frame.codewords(older.bits, newer.bits))


def pair_clean(older, newer):
    return bool(gf.syndrome_zero(pair_syndromes(older, newer), newer.code).all())


def trusted_count(block, slots):
    """prev_words carried by a decoded block, or None when it cannot be trusted."""
    _, copies = frame.overhead_copies(block.bits)
    valid = []
    for copy in copies:
        fields, ok = frame.unpack_copy(copy)
        if ok:
            valid.append((copy, fields))
    if not valid or len({copy for copy, _ in valid}) > 1:
        return None
    count = valid[0][1].prev_words
    return count if count <= slots else None


def overhead_vote(block):
    """The frame-field copy on which every CRC-valid copy agrees, or None."""
    _, copies = frame.overhead_copies(block.bits)
    valid = {copy for copy in copies if frame.unpack_copy(copy)[1]}
    return valid.pop() if len(valid) == 1 else None


def own_code_differs(block):
    _, copies = frame.overhead_copies(block.bits)
    for copy in copies:
        fields, ok = frame.unpack_copy(copy)
        if ok and fields.code != block.code:
            return True
    return False


class WindowDecoder:
    """Decodes a stream of aligned blocks and delivers B(m-7) in period m.

    passes is RX_PASSES in effect, either a number or a function of the period. issued, when
    given, is a function of the period that names how many groups the pass issued, or None for a
    whole pass. Every pass so named is kept in issue_counts as (period, groups, groups issued).
    """

    def __init__(self, passes=WINDOW_PAIRS, issued=None):
        self.blocks = {}
        self.passes = passes
        self.issued = issued
        self.issue_counts = []
        self.counters = Counters()

    def passes_in(self, period):
        return self.passes(period) if callable(self.passes) else self.passes

    def push(self, block):
        deliveries = self.start_period(block.index)
        self.blocks[block.index] = block
        return deliveries

    def start_period(self, period):
        """Deliver B(period-7) and run the pass of the period, before B(period) is stored."""
        deliveries = []

        # Deliver from the state the previous pass left
        departing = self.blocks.get(period - DELIVERY_LAG)
        if departing is not None:
            deliveries.append(self.deliver(departing))
        self._count_departed(period - WINDOW_BLOCKS)

        # Keep the overhead vote that the delivery read, to compare after the pass
        reader = self.blocks.get(period - WINDOW_BLOCKS)
        if departing is None or departing.marked or reader is None:
            reader = None
        else:
            vote_before = overhead_vote(reader)
            count_before = trusted_count(reader, frame.SLOTS[departing.code])

        self.run_pass(period, self.issued_codewords(period))

        # Count the reads that this pass would have answered differently
        if reader is not None:
            self.counters.overhead_reads += 1
            if overhead_vote(reader) != vote_before:
                self.counters.overhead_changed += 1
            if trusted_count(reader, frame.SLOTS[departing.code]) != count_before:
                self.counters.count_changed += 1

        for index in [index for index in self.blocks if index < period - DELIVERY_LAG]:
            del self.blocks[index]
        return deliveries

    def flush(self, period):
        """Mark every stored block whose delivery has not started when period begins."""
        flushed = sorted(index for index in self.blocks if index >= period - DELIVERY_LAG)
        for index in flushed:
            self.blocks[index].marked = True
        return flushed

    def pass_pairs(self, period):
        """(older, newer) of every pair that the pass of a period decodes, oldest first."""
        pairs = []
        for newest in range(period - self.passes_in(period), period):
            older = self.blocks.get(newest - 1)
            newer = self.blocks.get(newest)
            if older is None or newer is None or older.marked or newer.marked:
                continue
            pairs.append((older, newer))
        return pairs

    def issued_codewords(self, period):
        """Codewords of the pass in issue order that the design decoded, or None for all of them."""
        if self.issued is None:
            return None
        issued = self.issued(period)
        if issued is None:
            return None
        groups = PAIR_GROUPS * len(self.pass_pairs(period))
        self.issue_counts.append((period, groups, issued))
        return None if issued >= groups else GROUP * issued

    def run_pass(self, period, codewords=None):
        """One pass over the newest pairs, oldest first.

        With codewords, only that many are decoded, counted in issue order, as in a pass that
        the issue deadline cut short.
        """
        left = codewords
        for older, newer in self.pass_pairs(period):
            if left is None or left >= frame.N:
                self.decode_pair(older, newer)
            elif left > 0:
                self.decode_pair(older, newer, left)
            else:
                break
            if left is not None:
                left = max(0, left - frame.N)

    def decode_pair(self, older, newer, codewords=None):
        # All codewords of a pair are disjoint, so one batch is exact, also over the first ones only
        syn = pair_syndromes(older, newer)
        if codewords is not None:
            syn = syn[:codewords]
        status, positions = gf.decode(syn, newer.code)
        rows, slots = np.nonzero(positions >= 0)
        places = positions[rows, slots]
        in_column = places < frame.N

        column_rows = places[in_column]
        column_cols = rows[in_column]
        row_rows = rows[~in_column]
        row_cols = places[~in_column] - frame.N
        before = np.concatenate([older.bits[column_rows, column_cols], newer.bits[row_rows, row_cols]])
        self.counters.corr_ones += int(before.sum())
        self.counters.corr_zeros += int(before.size - before.sum())

        older.bits[column_rows, column_cols] ^= 1
        newer.bits[row_rows, row_cols] ^= 1
        return status

    def _count_departed(self, newest):
        older = self.blocks.get(newest - 1)
        newer = self.blocks.get(newest)
        if older is None or newer is None or older.marked or newer.marked:
            return
        syn = pair_syndromes(older, newer)
        self.counters.failed_cw += int((~gf.syndrome_zero(syn, newer.code)).sum())

    def deliver(self, block):
        slots = frame.SLOTS[block.code]
        if block.marked:
            self.counters.bad_blocks += 1
            return Delivery(block.index, [0] * slots, True, slots, ["marked"])

        reasons = []
        following = self.blocks.get(block.index + 1)
        count = trusted_count(following, slots) if following is not None else None
        if count is None:
            reasons.append("no trustworthy count")
            count = slots
        previous = self.blocks.get(block.index - 1)
        if previous is None or not pair_clean(previous, block):
            reasons.append("nonzero syndrome in its older pair")
        if following is None or not pair_clean(block, following):
            reasons.append("nonzero syndrome in its newer pair")
        if own_code_differs(block):
            reasons.append("own copies name another code")

        bad = bool(reasons)
        if bad:
            self.counters.bad_blocks += 1
        words = frame.payload_words(block.bits, block.code, count) if count else []
        return Delivery(block.index, words, bad, count, reasons)
