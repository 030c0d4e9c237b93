# Receive trace check

from dataclasses import dataclass, field

import numpy as np

from . import channel, frame
from .rxline import BLOCK_BITS, NotModelled, find_lock, receive_stream

REG_CTRL = 0x004
REG_RX_PASSES = 0x020
REG_RX_STATUS = 0x024
CTRL_RX_RESET = 1 << 1
PASSES_RESET = 5
PASSES_MASK = 0x7
PASSES_MAX = 5
STATUS_LOCKED = 1 << 0
STATUS_PASSES_LSB = 4
LATENCY_MAX = 3375
STARTUP_BLOCKS = 3

# Boundary of period j is the edge of the word holding the first bit of block j plus an
# offset the specification leaves open. Every offset in this range is tried.
BOUNDARY_OFFSETS = range(-BLOCK_BITS // frame.W // 2, BLOCK_BITS // frame.W)


@dataclass
class Epoch:
    """One stretch of receive traffic between resets."""

    start: int
    end: int = None
    words: list = field(default_factory=list)
    edges: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    beat_edges: list = field(default_factory=list)
    reads: list = field(default_factory=list)

    def continuous(self):
        return all(later - earlier == 1 for earlier, later in zip(self.edges, self.edges[1:]))

    def word_edge(self, index):
        if index < len(self.edges):
            return self.edges[index]
        return self.edges[-1] + index - len(self.edges) + 1


class RxCheck:
    def __init__(self, trace):
        self.trace = trace
        self.failures = []
        self.passes_writes = []
        self.epochs = []
        self.latencies = []

    def fail(self, text):
        self.failures.append(f"{self.trace.name}: {text}")

    # Split the trace into receive epochs and collect RX_PASSES writes

    def split(self):
        hardware_up = False
        rx_reset = False
        passes = PASSES_RESET
        epoch = None
        pending_start = None
        writes = [(-1, PASSES_RESET)]
        self.passes_writes = writes

        def close(edge):
            nonlocal epoch
            if epoch is not None:
                epoch.end = edge
                self.epochs.append(epoch)
            epoch = None

        pending_close = None
        for record in self.trace.records:
            edge = record.edge

            # A soft reset keeps the traffic of its write edge in the old epoch
            if pending_close is not None and edge > pending_close:
                close(pending_close)
                pending_close = None
            if pending_start is not None and edge >= pending_start:
                epoch = Epoch(pending_start)
                pending_start = None

            if record.kind == "H":
                if record.fields[0] == "0":
                    if pending_close is not None:
                        close(pending_close)
                        pending_close = None
                    close(edge - 1)
                    pending_start = None
                    hardware_up = False
                    rx_reset = False
                    passes = PASSES_RESET
                    writes.append((edge, PASSES_RESET))
                else:
                    hardware_up = True
                    if not rx_reset:
                        pending_start = edge + 1
            elif record.kind == "W" and record.fields[2] == "0":
                address = int(record.fields[0], 16) & ~0x3
                data = int(record.fields[1], 16)
                if address == REG_CTRL:
                    wanted = bool(data & CTRL_RX_RESET)
                    if wanted and not rx_reset:
                        pending_close = edge
                        pending_start = None
                    elif not wanted and rx_reset and hardware_up:
                        pending_start = edge + 2
                    rx_reset = wanted
                elif address == REG_RX_PASSES:
                    value = data & PASSES_MASK
                    if value > PASSES_MAX:
                        self.fail(f"edge {edge}: RX_PASSES write of {value} answered without PSLVERR")
                    else:
                        passes = value
                        writes.append((edge, passes))
            elif record.kind == "R" and int(record.fields[0], 16) & ~0x3 == REG_RX_STATUS:
                if epoch is not None:
                    epoch.reads.append((edge, int(record.fields[1], 16)))
            elif record.kind == "I":
                if epoch is not None:
                    epoch.words.append(int(record.fields[0], 16))
                    epoch.edges.append(edge)
            elif record.kind == "X":
                if epoch is None:
                    self.fail(f"edge {edge}: client word while the receiver is in reset")
                else:
                    epoch.beats.append((int(record.fields[0], 16), int(record.fields[1]), int(record.fields[2])))
                    epoch.beat_edges.append(edge)
        close(self.trace.end_edge if pending_close is None else pending_close)

    # Expected deliveries of one epoch for one boundary offset

    def passes_at(self, edge):
        value = PASSES_RESET
        for write_edge, written in self.passes_writes:
            if write_edge < edge:
                value = written
        return value

    def schedule(self, epoch, lock_bit, blocks, offset):
        """RX_PASSES in effect in every period from the lock block on."""
        periods = []
        for period in range(blocks + 2):
            first_word = (lock_bit + period * BLOCK_BITS) // frame.W
            periods.append(self.passes_at(epoch.word_edge(first_word) + offset))
        return tuple(periods)

    def fits_reads(self, epoch, lock_bit, offset, periods):
        boundaries = [epoch.word_edge((lock_bit + period * BLOCK_BITS) // frame.W) + offset
                      for period in range(len(periods))]
        for edge, value in epoch.reads:
            if not value & STATUS_LOCKED:
                continue
            seen = [period for period, boundary in enumerate(boundaries) if boundary <= edge - 1]
            if not seen or seen[-1] < 1 or seen[-1] >= len(periods) - 1:
                continue
            if (value >> STATUS_PASSES_LSB) & PASSES_MASK != periods[seen[-1]]:
                return False
        return True

    def check_epoch(self, number, epoch):
        label = f"epoch {number} (edges {epoch.start} to {epoch.end})"
        print(f"check_rx: {label}: {len(epoch.words)} line words, {len(epoch.beats)} client words", flush=True)
        stream = channel.words_to_stream(epoch.words) if epoch.words else np.zeros(0, dtype=np.uint8)
        start = find_lock(stream)
        if start is None:
            if epoch.beats:
                self.fail(f"{label}: {len(epoch.beats)} client words without three good frames on the line")
            return
        lock_bit = start + 2 * BLOCK_BITS
        blocks = (stream.size - lock_bit) // BLOCK_BITS
        print(f"check_rx: {label}: first good frame at bit {start}, lock block at edge "
              f"{epoch.word_edge(lock_bit // frame.W)}, {blocks} whole blocks", flush=True)

        # Try every boundary offset that the RX_STATUS reads allow
        schedules = {}
        for offset in BOUNDARY_OFFSETS:
            periods = self.schedule(epoch, lock_bit, blocks, offset)
            if self.fits_reads(epoch, lock_bit, offset, periods):
                schedules.setdefault(periods, []).append(offset)
        if not schedules:
            self.fail(f"{label}: RX_STATUS passes in effect fits no single block boundary timing")
            return
        if len(schedules) > 1:
            print(f"check_rx: {label}: {len(schedules)} RX_PASSES schedules fit the boundary timing", flush=True)

        best = None
        for periods, offsets in schedules.items():
            try:
                result = receive_stream(stream, lambda period, table=periods: table[min(period, len(table) - 1)])
            except NotModelled as error:
                self.fail(f"{label}: the model cannot decide this line ({error})")
                return
            mismatch = self.compare(epoch, result)
            if best is None or mismatch[0] > best[1][0]:
                best = (result, mismatch, periods, offsets)
            if mismatch[1] is None:
                break

        result, (matched, problem), periods, offsets = best
        if len(schedules) > 1 or any(value != periods[0] for value in periods):
            print(f"check_rx: {label}: RX_PASSES by period {list(periods)}, boundary offset "
                  f"{offsets[0]} to {offsets[-1]} edges", flush=True)
        if problem is not None:
            self.fail(f"{label}: {problem}")
            return
        self.measure(label, epoch, result)

        # The lock block is never decoded, so on a noisy line blocks 1 and 2 may still be flagged
        flagged = [delivery.index for delivery in result.deliveries
                   if delivery.bad and delivery.index >= STARTUP_BLOCKS and delivery.words]
        print(f"check_rx: {label}: {len(flagged)} flagged blocks after start-up {flagged[:8]}", flush=True)
        if flagged and self.trace.meta.get("rx_clean_after_startup") == "1":
            self.fail(f"{label}: block {flagged[0]} is flagged after start-up")

    def compare(self, epoch, result):
        """Number of client words that match, and the first problem or None."""
        expected = result.beats()
        owners = [(delivery.index, position)
                  for delivery in result.deliveries for position in range(len(delivery.words))]
        for number, (seen, edge) in enumerate(zip(epoch.beats, epoch.beat_edges)):
            if number >= len(expected):
                return number, (f"edge {edge}: client word {number} is beyond the {len(expected)} "
                                f"the model delivers, seen {seen[0]:0128x} tuser {seen[1]} tlast {seen[2]}")
            if seen != expected[number]:
                block, word = owners[number]
                want = expected[number]
                return number, (f"edge {edge}, block {block}, word {word}: expected tuser {want[1]} "
                                f"tlast {want[2]} data {want[0]:0128x}, seen tuser {seen[1]} tlast {seen[2]} "
                                f"data {seen[0]:0128x}")

        # Every block whose period ended a whole period before the epoch end must be out
        required = sum(len(delivery.words) for delivery in result.deliveries
                       if delivery.index + 9 <= result.blocks)
        if len(epoch.beats) < required:
            number = len(epoch.beats)
            block, word = owners[number]
            return number, (f"block {block}, word {word}: missing, {required} client words expected "
                            f"by edge {epoch.end}, {len(epoch.beats)} seen")
        return len(epoch.beats), None

    def measure(self, label, epoch, result):
        last_bits = result.last_bits()
        latencies = [edge - epoch.word_edge(bit // frame.W)
                     for edge, bit in zip(epoch.beat_edges, last_bits)]
        if not latencies:
            print(f"check_rx: {label}: no client words to time", flush=True)
            return
        low, high = min(latencies), max(latencies)
        if not epoch.continuous():
            print(f"check_rx: {label}: line has valid gaps, latency {low} to {high} cycles (not checked)", flush=True)
            return
        print(f"check_rx: {label}: latency {low} to {high} cycles over {len(latencies)} client words", flush=True)
        self.latencies += latencies
        if high > LATENCY_MAX:
            self.fail(f"{label}: latency of {high} cycles exceeds {LATENCY_MAX}")

    def run(self):
        self.split()
        if not self.epochs:
            self.fail("no receive traffic after a reset")
        for number, epoch in enumerate(self.epochs):
            self.check_epoch(number, epoch)
        if self.latencies:
            values = sorted(set(self.latencies))
            if len(values) > 1:
                self.fail(f"latency is not constant, {len(values)} values from {values[0]} to {values[-1]} cycles")
            else:
                print(f"check_rx: latency {values[0]} cycles on every timed client word", flush=True)
        expected_words = any(epoch.beats for epoch in self.epochs)
        if not expected_words and self.trace.meta.get("expect_client", "1") == "1":
            self.fail("no client words delivered")
        return self.failures
