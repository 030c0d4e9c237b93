# Receive trace check

from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

from . import channel, frame
from .rxline import BLOCK_BITS, frame_stream, receive_stream
from .window import DELIVERY_LAG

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
RELOCK_WORDS_MAX = 1800
BLOCK_WORDS = BLOCK_BITS // frame.W

# Blocks after a marked block whose older pairs were never decoded, so noise may flag them
EXCUSED_AFTER_MARK = 2

# A skip reported this soon after a boundary belongs to the pass that the boundary cut short
SKIP_REPORT_CYCLES = 8

# Boundary of period j is the edge of the word holding the first bit of block j plus an
# offset the specification leaves open. Every offset in this range is tried.
BOUNDARY_OFFSETS = range(-BLOCK_BITS // frame.W // 2, BLOCK_BITS // frame.W)


@dataclass
class Epoch:
    """One stretch of receive traffic between resets."""

    start: int
    end: int = None
    hardware: int = 0
    words: list = field(default_factory=list)
    edges: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    beat_edges: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    slips: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    skips: list = field(default_factory=list)

    def continuous(self):
        return all(later - earlier == 1 for earlier, later in zip(self.edges, self.edges[1:]))

    def word_edge(self, index):
        if index < len(self.edges):
            return self.edges[index]
        return self.edges[-1] + index - len(self.edges) + 1


class EpochSplit:
    """Receive epochs of a trace with their line and client words, and the resets between them.

    make_epoch(start, hardware=n) builds each epoch, where n counts the hardware resets
    that ended before it, from 0.
    """

    def __init__(self, trace, make_epoch=Epoch):
        self.trace = trace
        self.make_epoch = make_epoch
        self.epochs = []
        self.hardware_resets = []
        self.rx_reset_edges = []

    def records(self):
        """Yield every record with the epoch that holds it, or None while the receiver is in reset."""
        hardware = -1
        hardware_up = False
        rx_reset = False
        epoch = None
        pending_start = None
        pending_close = None
        early_words = []

        def close(edge):
            nonlocal epoch
            if epoch is not None:
                epoch.end = edge
                self.epochs.append(epoch)
            epoch = None

        for record in self.trace.records:
            edge = record.edge

            # A soft reset keeps the traffic of its write edge in the old epoch
            if pending_close is not None and edge > pending_close:
                close(pending_close)
                pending_close = None
            if pending_start is not None and edge >= pending_start:
                epoch = self.make_epoch(pending_start, hardware=hardware)
                for early_edge, early_word in early_words:
                    epoch.words.append(early_word)
                    epoch.edges.append(early_edge)
                early_words = []
                pending_start = None

            if record.kind == "H":
                if record.fields[0] == "0":
                    if pending_close is not None:
                        close(pending_close)
                        pending_close = None
                    close(edge - 1)
                    pending_start = None
                    early_words = []
                    hardware_up = False
                    rx_reset = False
                    self.hardware_resets.append(edge)
                else:
                    hardware += 1
                    hardware_up = True
                    if not rx_reset:
                        pending_start = edge + 1
            elif (record.kind == "W" and record.fields[2] == "0"
                  and int(record.fields[0], 16) & ~0x3 == REG_CTRL):
                wanted = bool(int(record.fields[1], 16) & CTRL_RX_RESET)
                if wanted and not rx_reset:
                    pending_close = edge
                    pending_start = None
                    self.rx_reset_edges.append(edge)
                elif not wanted and rx_reset:
                    # The end of rst_ni opens the epoch when the release comes while it is low
                    if hardware_up:
                        pending_start = edge + 2
                    self.rx_reset_edges.append(edge)
                rx_reset = wanted
            elif record.kind == "I" and epoch is not None:
                epoch.words.append(int(record.fields[0], 16))
                epoch.edges.append(edge)
            elif record.kind == "I" and pending_start is not None and edge == pending_start - 1:
                # Keep a line word at the edge where the reset ends, which the line port takes
                early_words.append((edge, int(record.fields[0], 16)))
            elif record.kind == "X" and epoch is not None:
                epoch.beats.append((int(record.fields[0], 16), int(record.fields[1]), int(record.fields[2])))
                epoch.beat_edges.append(edge)
            yield record, epoch
        close(self.trace.end_edge if pending_close is None else pending_close)


class RxCheck:
    def __init__(self, trace):
        self.trace = trace
        self.failures = []
        self.passes_writes = []
        self.epochs = []
        self.timed = []

    def fail(self, text):
        self.failures.append(f"{self.trace.name}: {text}")

    # Split the trace into receive epochs and collect RX_PASSES writes

    def split(self):
        writes = [(-1, PASSES_RESET)]
        self.passes_writes = writes
        splitter = EpochSplit(self.trace)
        for record, epoch in splitter.records():
            edge = record.edge
            if record.kind == "H" and record.fields[0] == "0":
                writes.append((edge, PASSES_RESET))
            elif (record.kind == "W" and record.fields[2] == "0"
                  and int(record.fields[0], 16) & ~0x3 == REG_RX_PASSES):
                value = int(record.fields[1], 16) & PASSES_MASK
                if value > PASSES_MAX:
                    self.fail(f"edge {edge}: RX_PASSES write of {value} answered without PSLVERR")
                else:
                    writes.append((edge, value))
            elif record.kind == "R" and int(record.fields[0], 16) & ~0x3 == REG_RX_STATUS:
                if epoch is not None:
                    epoch.reads.append((edge, int(record.fields[1], 16)))
            elif record.kind == "S":
                if epoch is None:
                    self.fail(f"edge {edge}: slip record while the receiver is in reset")
                else:
                    epoch.slips.append((edge, int(record.fields[0])))
            elif record.kind == "X" and epoch is None:
                self.fail(f"edge {edge}: client word while the receiver is in reset")
            elif record.kind == "P" and epoch is not None and int(record.fields[0]) >= epoch.start:
                epoch.passes.append((int(record.fields[0]), int(record.fields[1]), edge))
            elif record.kind == "K" and epoch is not None:
                epoch.skips.append((edge, int(record.fields[0])))
        self.epochs = splitter.epochs

    # Expected deliveries of one epoch for one boundary offset

    def passes_at(self, edge):
        value = PASSES_RESET
        for write_edge, written in self.passes_writes:
            if write_edge < edge:
                value = written
        return value

    def schedule(self, epoch, starts, offset):
        """RX_PASSES in effect in every block period, from the first lock block on."""
        return tuple(self.passes_at(epoch.word_edge(starts[period] // frame.W) + offset)
                     for period in range(len(starts)))

    def fits_reads(self, epoch, starts, offset, periods):
        boundaries = [epoch.word_edge(starts[period] // frame.W) + offset for period in range(len(periods))]
        for edge, value in epoch.reads:
            if not value & STATUS_LOCKED:
                continue
            latest = bisect_right(boundaries, edge - 1) - 1
            if latest < 1 or latest >= len(periods) - 1:
                continue
            if (value >> STATUS_PASSES_LSB) & PASSES_MASK != periods[latest]:
                return False
        return True

    def check_epoch(self, number, epoch):
        label = f"epoch {number} (edges {epoch.start} to {epoch.end})"
        print(f"check_rx: {label}: {len(epoch.words)} line words, {len(epoch.beats)} client words", flush=True)
        stream = channel.words_to_stream(epoch.words) if epoch.words else np.zeros(0, dtype=np.uint8)
        framing = frame_stream(stream)
        if framing.first_good is None:
            if epoch.beats:
                self.fail(f"{label}: {len(epoch.beats)} client words without three good frames on the line")
            if epoch.slips:
                self.fail(f"{label}: {len(epoch.slips)} slips on a line the receiver never locks to")
            return
        takes = framing.takes()
        starts = {take.index: take.start for take in takes}
        print(f"check_rx: {label}: first good frame at bit {framing.first_good}, lock block at edge "
              f"{epoch.word_edge(takes[0].start // frame.W)}, {len(takes)} blocks taken", flush=True)
        for index, text in framing.events:
            print(f"check_rx: {label}: model block {index}: {text}", flush=True)
        losses = sum(text.startswith("loss") for _, text in framing.events)
        print(f"check_rx: {label}: model declares {framing.slips} slips, {losses} losses of lock and "
              f"{sum(take.kind == 'lock' for take in takes) - 1} relocks", flush=True)

        passes = self.pass_periods(label, epoch, starts)
        if passes is None:
            return
        issued = {period: groups for period, (_, groups, _) in passes.items()}

        # Try every boundary offset that the RX_STATUS reads allow
        schedules = {}
        for offset in BOUNDARY_OFFSETS:
            periods = self.schedule(epoch, starts, offset)
            if self.fits_reads(epoch, starts, offset, periods):
                schedules.setdefault(periods, []).append(offset)
        if not schedules:
            self.fail(f"{label}: RX_STATUS passes in effect fits no single block boundary timing")
            return
        if len(schedules) > 1:
            print(f"check_rx: {label}: {len(schedules)} RX_PASSES schedules fit the boundary timing", flush=True)

        best = None
        for periods, offsets in schedules.items():
            result = receive_stream(stream, lambda period, table=periods: table[min(period, len(table) - 1)],
                                    framing, issued.get)
            mismatch = self.compare(epoch, result)
            if best is None or mismatch[0] > best[1][0]:
                best = (result, mismatch, periods, offsets)
            if mismatch[1] is None:
                break

        result, (matched, problem), periods, offsets = best
        if len(schedules) > 1 or any(value != periods[0] for value in periods):
            print(f"check_rx: {label}: RX_PASSES by period {list(periods)}, boundary offset "
                  f"{offsets[0]} to {offsets[-1]} edges", flush=True)
        counters = result.counters
        print(f"check_rx: {label}: model counters: corrected ones {counters.corr_ones}, corrected zeros "
              f"{counters.corr_zeros}, failed codewords {counters.failed_cw}, bad blocks {counters.bad_blocks}, "
              f"slips {counters.slips}, overhead reads changed by the next pass {counters.overhead_changed} "
              f"of {counters.overhead_reads}", flush=True)
        self.check_issue(label, epoch, result, passes)
        if problem is not None:
            self.fail(f"{label}: {problem}")
            return
        self.collect_timing(label, epoch, result)
        self.check_relock(label, epoch, result)

        # Blocks right after a marked block keep the undecoded errors of their older pair
        excused = set(result.marked)
        for index in result.marked:
            excused.update(range(index + 1, index + 1 + EXCUSED_AFTER_MARK))
        flagged = [delivery.index for delivery in result.deliveries
                   if delivery.bad and delivery.index not in excused and delivery.words]
        print(f"check_rx: {label}: {len(flagged)} flagged blocks outside marked blocks and the "
              f"{EXCUSED_AFTER_MARK} after each {flagged[:8]}", flush=True)
        if flagged and self.trace.meta.get("rx_clean_after_startup") == "1":
            self.fail(f"{label}: block {flagged[0]} is flagged after start-up")

    def pass_periods(self, label, epoch, starts):
        """The traced pass of every block period as (boundary edge, groups issued, edge written).

        A pass belongs to the period in whose first 450 valid line words its boundary falls.
        """
        found = {}
        first_words = sorted((start // frame.W, period) for period, start in starts.items())
        words = np.array([word for word, _ in first_words], dtype=np.int64)
        for boundary, groups, written in epoch.passes:
            word = int(np.searchsorted(epoch.edges, boundary, side="right")) - 1
            place = int(np.searchsorted(words, word, side="right")) - 1
            if place < 0 or word >= words[place] + BLOCK_WORDS:
                if groups:
                    self.fail(f"{label}: the pass starting at edge {boundary} issues {groups} groups outside "
                              f"every block period")
                    return None
                continue
            period = first_words[place][1]
            if period in found:
                self.fail(f"{label}: passes at edges {found[period][0]} and {boundary} both start in block "
                          f"period {period}")
                return None
            found[period] = (boundary, groups, written)
        return found

    def check_issue(self, label, epoch, result, passes):
        """Every pass issues the groups of its pairs less those counted as skipped."""
        boundaries = sorted({boundary for boundary, _, _ in epoch.passes} |
                            {written for _, _, written in epoch.passes})
        owners = np.array(boundaries, dtype=np.int64)
        skipped = {}
        for edge, count in epoch.skips:
            place = int(np.searchsorted(owners, edge - SKIP_REPORT_CYCLES, side="right")) - 1
            if place >= 0:
                skipped[boundaries[place]] = skipped.get(boundaries[place], 0) + count
        cut = 0
        for period, groups, issued in result.issue_counts:
            boundary, _, written = passes[period]
            count = skipped.get(boundary, 0)
            if issued < groups:
                cut += 1
                print(f"check_rx: {label}: pass of period {period} (edge {boundary}) issues {issued} of "
                      f"{groups} groups, {count} counted as skipped", flush=True)
            if issued > groups:
                self.fail(f"{label}: the pass of period {period} issues {issued} groups, its pairs hold {groups}")
            elif written + SKIP_REPORT_CYCLES <= epoch.end and issued + count != groups:
                self.fail(f"{label}: the pass of period {period} issues {issued} of {groups} groups and counts "
                          f"{count} skipped")
        print(f"check_rx: {label}: {len(result.issue_counts)} passes traced, {cut} cut short, "
              f"{sum(count for _, count in epoch.skips)} groups counted as skipped", flush=True)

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
                       if delivery.index + 9 <= result.whole_blocks)
        if len(epoch.beats) < required:
            number = len(epoch.beats)
            block, word = owners[number]
            return number, (f"block {block}, word {word}: missing, {required} client words expected "
                            f"by edge {epoch.end}, {len(epoch.beats)} seen")
        return len(epoch.beats), None

    def collect_timing(self, label, epoch, result):
        """Keep the line word of the last payload bit and the edge of every client word of an unmarked block."""
        owners = [delivery.index for delivery in result.deliveries for _ in delivery.words]

        # A slip or loss at B(j+7) can still mark B(j), so no word of B(j) leaves before B(j+7) starts
        for owner, edge in zip(owners, epoch.beat_edges):
            later = result.starts.get(owner + DELIVERY_LAG)
            if later is not None and edge < epoch.word_edge(later // frame.W):
                self.fail(f"{label}: edge {edge}: a word of block {owner} leaves before block "
                          f"{owner + DELIVERY_LAG} starts at edge {epoch.word_edge(later // frame.W)}")
                break
        last_words = []
        beat_edges = []
        places = []
        positions = [position for delivery in result.deliveries for position in range(len(delivery.words))]
        for owner, position, edge, bit in zip(owners, positions, epoch.beat_edges, result.last_bits()):
            if owner not in result.marked:
                last_words.append(bit // frame.W)
                beat_edges.append(edge)
                places.append((owner, position))
        if not last_words:
            print(f"check_rx: {label}: no client words of unmarked blocks to time", flush=True)
            return
        edges = np.array(epoch.edges, dtype=np.int64)
        last_words = np.array(last_words, dtype=np.int64)
        beat_edges = np.array(beat_edges, dtype=np.int64)
        spread = beat_edges - edges[last_words]
        gaps = epoch.edges[-1] - epoch.edges[0] + 1 - edges.size
        print(f"check_rx: {label}: {last_words.size} client words of unmarked blocks to time, {gaps} gap "
              f"cycles on the line, {int(spread.min())} to {int(spread.max())} cycles after the line word "
              f"of their last payload bit", flush=True)
        self.timed.append((label, edges, last_words, beat_edges, places))

    def check_latency(self):
        """Find the pairs (N valid words, C cycles) that fit every timed client word of the test."""
        if not self.timed:
            return
        total = sum(timed[2].size for timed in self.timed)
        reach = min(edges.size - 1 - int(last_words.max()) for _, edges, last_words, _, _ in self.timed)
        fits = []
        closest = None
        for words in range(0, min(reach, LATENCY_MAX) + 1):
            cycles = np.concatenate([beat_edges - edges[last_words + words]
                                     for _, edges, last_words, beat_edges, _ in self.timed])
            low, high = int(cycles.min()), int(cycles.max())
            if low == high and low >= 0 and words + low <= LATENCY_MAX:
                fits.append((words, low))
            if closest is None or high - low < closest[2] - closest[1]:
                closest = (words, low, high)
        if not fits:
            if closest is None:
                self.fail(f"latency: no line word arrives after the client words of {total} timed words")
                return
            words, low, high = closest
            self.fail(f"latency: no constant N valid words and C cycles fit all {total} timed client words, "
                      f"closest N = {words} gives C from {low} to {high} cycles")

            # Name the first client word off the most common C at the closest N
            values, counts = np.unique(np.concatenate([beat_edges - edges[last_words + words]
                                                       for _, edges, last_words, beat_edges, _ in self.timed]),
                                       return_counts=True)
            usual = int(values[np.argmax(counts)])
            for label, edges, last_words, beat_edges, places in self.timed:
                cycles = beat_edges - edges[last_words + words]
                odd = np.nonzero(cycles != usual)[0]
                if odd.size:
                    first = int(odd[0])
                    block, position = places[first]
                    self.fail(f"latency: {label}: {odd.size} client words are not {usual} cycles after valid word "
                              f"N = {words}, first at edge {int(beat_edges[first])} (block {block}, word "
                              f"{position}, last payload bit in line word {int(last_words[first])} at edge "
                              f"{int(edges[last_words[first]])}) with {int(cycles[first])} cycles")
            return
        sums = sorted({words + cycles for words, cycles in fits})
        if len(fits) == 1:
            words, cycles = fits[0]
            print(f"check_rx: latency N = {words} valid words and C = {cycles} cycles fit all {total} timed "
                  f"client words, N + C = {words + cycles}", flush=True)
        else:
            print(f"check_rx: latency N valid words and C cycles fit all {total} timed client words for N from "
                  f"{fits[0][0]} to {fits[-1][0]} (C {fits[0][1]} to {fits[-1][1]}), N + C = "
                  f"{', '.join(str(value) for value in sums)} cycles", flush=True)

    def check_relock(self, label, epoch, result):
        """Valid line words from every slip the channel made to the next good frame taken as a block.

        A later slip flushes the blocks before it, so the marks it adds do not count here.
        """
        unmarked = sorted(start for index, start in result.starts.items() if index in result.good_frames)
        for edge, dropped in epoch.slips:
            what = "dropped" if dropped else "inserted"
            word = int(np.searchsorted(epoch.edges, edge))
            if word >= len(epoch.edges) or epoch.edges[word] != edge:
                self.fail(f"{label}: slip record at edge {edge} names no valid line word")
                continue
            following = [start for start in unmarked if start // frame.W > word]
            if not following:
                self.fail(f"{label}: bit {what} in line word {word} (edge {edge}): no unmarked block "
                          f"starts after it, {len(epoch.edges) - 1 - word} valid words follow")
                continue
            words = following[0] // frame.W - word
            print(f"check_rx: {label}: bit {what} in line word {word} (edge {edge}): relock after slip: "
                  f"{words} words ({words / BLOCK_WORDS:.2f} block periods)", flush=True)
            if words > RELOCK_WORDS_MAX:
                self.fail(f"{label}: relock after the slip at edge {edge} takes {words} valid line words, "
                          f"more than {RELOCK_WORDS_MAX}")

    def run(self):
        self.split()
        if not self.epochs:
            self.fail("no receive traffic after a reset")
        for number, epoch in enumerate(self.epochs):
            self.check_epoch(number, epoch)
        self.check_latency()
        expected_words = any(epoch.beats for epoch in self.epochs)
        if not expected_words and self.trace.meta.get("expect_client", "1") == "1":
            self.fail("no client words delivered")
        return self.failures
