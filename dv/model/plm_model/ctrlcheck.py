# Counter, interrupt, injection and end-to-end trace check

from bisect import bisect_right
from dataclasses import dataclass, field, fields as dataclass_fields, replace

import numpy as np

from . import channel, frame, rxline, window
from .rxcheck import PASSES_MASK, PASSES_RESET, REG_RX_PASSES, REG_RX_STATUS, Epoch, EpochSplit, RxCheck
from .txcheck import TxCheck

BLOCK_BITS = frame.N * frame.N

# Raised by model versions that stop at a line they do not follow
NOT_MODELLED = getattr(rxline, "NotModelled", ())

REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_CNT_CTRL = 0x028
CNT_SNAPSHOT = 1 << 0
CNT_CLEAR = 1 << 1

COUNTERS = {
    0x030: "corr_ones",
    0x034: "corr_zeros",
    0x038: "failed_cw",
    0x03C: "bad_blocks",
    0x040: "slips",
    0x044: "skipped",
    0x048: "late_passes",
}
COUNTER_NAMES = list(COUNTERS.values())

# Counters that must stay at zero at the error rates of these tests, whatever the model counts
ZERO_COUNTERS = ("skipped", "late_passes")

IRQ_MASK = 0xFF
IRQ_TX_REFUSED = 0
IRQ_TX_SWITCHED = 1
IRQ_RX_LOCK_CHANGE = 2
IRQ_RX_SLIP = 3
IRQ_RX_SWITCH_SEEN = 4
IRQ_RX_CODE_DISAGREE = 5
IRQ_RX_BAD_BLOCK = 6
IRQ_CNT_SATURATED = 7
STATUS_LOCKED = 0
STATUS_CODE = 1
STATUS_SWITCH_SEEN = 2
STATUS_DISAGREE = 3
STATUS_PASSES_LSB = 4
STATUS_COUNT_LSB = 16

# Periods around a snapshot in which the receiver may be, given the words it has taken.
# Delivery runs up to 7.5 periods behind the line, and the boundary may lead the first word
# of a block by half a period, as the receive checker assumes.
PERIODS_BEHIND = 3
PERIODS_AHEAD = 1

# Edges by which an interrupt status bit may be set apart from the status bit or client
# word that shows the same event
EVENT_SLACK = 2
DELIVERY_SLACK = 16

# RX_STATUS reads that land up to this many edges after the line word of a block start are
# counted as near it. Reads closer than RUN_GAP_EDGES form one run of back-to-back reads, which
# an arming write may interrupt.
NEAR_START_EDGES = 16
RUN_GAP_EDGES = 16

# A block period is at least 449 valid words, so two reads closer than that cannot skip a block
PERIOD_MIN_EDGES = 449

# Mismatched RX_STATUS reads reported one by one before the summary
STATUS_REPORTS = 4


def block_period(result, bits):
    """Block index of the receive model whose start is the last at or before a stream bit.

    The starts come from the model, so slips and relocks move them. Before the first block
    and after the last one the count runs on by whole blocks.
    """
    starts = [result.starts[index] for index in sorted(result.starts)]
    if not starts or bits < starts[0]:
        return (bits - result.lock_bit) // BLOCK_BITS
    last = bisect_right(starts, bits) - 1
    if last == len(starts) - 1:
        return last + (bits - starts[last]) // BLOCK_BITS
    return last


@dataclass
class RxEpoch(Epoch):
    passes: int = PASSES_RESET
    result: object = None
    history: dict = field(default_factory=dict)
    final: dict = None

    def words_before(self, edge):
        """Valid line words the receiver took before the given edge."""
        return int(np.searchsorted(np.asarray(self.edges, dtype=np.int64), edge, side="left"))


@dataclass
class Window:
    low: int
    high: int
    required: bool
    what: str


class _RecordingDecoder(window.WindowDecoder):
    """Window decoder that keeps the counters after every period."""

    latest = None

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.history = {}
        _RecordingDecoder.latest = self

    def start_period(self, period):
        deliveries = super().start_period(period)
        self.history[period] = replace(self.counters)
        return deliveries


def _counter_dict(counters):
    values = {name: 0 for name in COUNTER_NAMES}
    if counters is None:
        return values
    for item in dataclass_fields(counters):
        if item.name in values:
            values[item.name] = int(getattr(counters, item.name))
    return values


def _model_run(stream, passes):
    """Model result of one epoch with its counters after every period."""
    saved = rxline.WindowDecoder
    rxline.WindowDecoder = _RecordingDecoder
    _RecordingDecoder.latest = None
    try:
        result = rxline.receive_stream(stream, passes)
    finally:
        rxline.WindowDecoder = saved
    decoder = _RecordingDecoder.latest
    history = {} if decoder is None or result is None else dict(decoder.history)
    return result, history


class CtrlCheck:
    def __init__(self, trace, log=print):
        self.trace = trace
        self.log = log
        self.failures = []
        self.epochs = []
        self.hardware_resets = []
        self.rx_reset_edges = []

    def fail(self, text):
        self.failures.append(f"{self.trace.name}: {text}")

    def run(self):
        self.log(f"check_ctrl: test {self.trace.name}, {len(self.trace.records)} records up to edge "
                 f"{self.trace.end_edge}")
        for name, checker in (("transmit", TxCheck), ("receive", RxCheck)):
            found = checker(self.trace).run()
            self.log(f"check_ctrl: {name} checker reports {len(found)} failures")
            self.failures += [f"{name} checker: {text}" for text in found]
        self.split()
        for number, epoch in enumerate(self.epochs):
            self.model_epoch(number, epoch)
        self.check_counters()
        self.check_injections()
        self.check_end_to_end()
        self.check_interrupts()
        self.check_status_blocks()
        return self.failures

    # Receive epochs and their model results

    def split(self):
        passes = PASSES_RESET

        def start(edge, hardware):
            return RxEpoch(edge, hardware=hardware, passes=passes)

        splitter = EpochSplit(self.trace, start)
        for record, epoch in splitter.records():
            if record.kind == "H" and record.fields[0] == "0":
                passes = PASSES_RESET
            elif (record.kind == "W" and record.fields[2] == "0"
                  and int(record.fields[0], 16) & ~0x3 == REG_RX_PASSES):
                passes = int(record.fields[1], 16) & PASSES_MASK
                if epoch is not None and epoch.words:
                    self.fail(f"edge {record.edge}: RX_PASSES changes inside a receive epoch, which this "
                              f"checker does not follow")
                elif epoch is not None:
                    epoch.passes = passes
        self.epochs = splitter.epochs
        self.hardware_resets = splitter.hardware_resets
        self.rx_reset_edges = splitter.rx_reset_edges

    def model_epoch(self, number, epoch):
        if not epoch.words:
            return
        stream = channel.words_to_stream(epoch.words)
        try:
            epoch.result, epoch.history = _model_run(stream, epoch.passes)
        except NOT_MODELLED as error:
            self.fail(f"receive epoch {number}: the model cannot decide this line ({error})")
            return
        if epoch.result is None:
            self.log(f"check_ctrl: receive epoch {number} (edges {epoch.start} to {epoch.end}) never locks")
            return
        epoch.final = _counter_dict(epoch.result.counters)
        self.log(f"check_ctrl: receive epoch {number} (edges {epoch.start} to {epoch.end}), "
                 f"{len(epoch.words)} line words, lock block at bit {epoch.result.lock_bit}, "
                 f"model counters {epoch.final}")

    def counters_after(self, epoch, period):
        """Model counters once the given period has started, zero before lock."""
        if epoch.result is None or period < 0:
            return {name: 0 for name in COUNTER_NAMES}
        known = [index for index in epoch.history if index <= period]
        if not known:
            values = {name: 0 for name in COUNTER_NAMES}
        elif max(known) == max(epoch.history):
            values = dict(epoch.final)
        else:
            values = _counter_dict(epoch.history[max(known)])
            values["slips"] = self.slips_by(epoch, max(known))
        return values

    @staticmethod
    def slips_by(epoch, period):
        """Slips the model declares up to the start of the given period, or None when it cannot tell."""
        framing = getattr(epoch.result, "framing", None)
        if framing is None:
            return 0 if epoch.final["slips"] == 0 else None
        return sum(1 for index, text in framing.events if text.startswith("slip") and index <= period)

    def epoch_range(self, epoch, edge):
        """Lowest and highest model counters of one epoch at an edge."""
        if epoch.result is None:
            zero = {name: 0 for name in COUNTER_NAMES}
            return zero, dict(zero)
        bits = epoch.words_before(edge) * frame.W
        period = block_period(epoch.result, bits)
        low = self.counters_after(epoch, period - PERIODS_BEHIND)
        high = self.counters_after(epoch, period + PERIODS_AHEAD)
        for name in COUNTER_NAMES:
            if low[name] is None:
                low[name] = 0
            if high[name] is None:
                high[name] = epoch.final[name]
        return low, high

    def total_range(self, edge):
        """Counts since the last hardware reset that the live counters can hold at an edge."""
        low = {name: 0 for name in COUNTER_NAMES}
        high = {name: 0 for name in COUNTER_NAMES}
        resets = [reset for reset in self.hardware_resets if reset <= edge]
        hardware = len(resets) - 1
        for epoch in self.epochs:
            if epoch.hardware != hardware or epoch.start > edge:
                continue
            epoch_low, epoch_high = self.epoch_range(epoch, min(edge, epoch.end + 1))
            for name in COUNTER_NAMES:
                low[name] += epoch_low[name]
                high[name] += epoch_high[name]
        return low, high

    # Counters

    def counter_operations(self):
        """Snapshots, clears and hardware resets in order, with the snapshot values read back."""
        operations = []
        current = None
        for record in self.trace.records:
            if record.kind == "H" and record.fields[0] == "0":
                current = {"kind": "reset", "edge": record.edge, "values": {name: 0 for name in COUNTER_NAMES}}
                operations.append(current)
            elif record.kind == "W" and record.fields[2] == "0" and int(record.fields[0], 16) & ~0x3 == REG_CNT_CTRL:
                data = int(record.fields[1], 16)
                if data & CNT_SNAPSHOT:
                    current = {"kind": "snapshot", "edge": record.edge, "clear": bool(data & CNT_CLEAR),
                               "values": {}}
                    operations.append(current)
                elif data & CNT_CLEAR:
                    operations.append({"kind": "clear", "edge": record.edge})
            elif record.kind == "R" and int(record.fields[0], 16) & ~0x3 in COUNTERS:
                name = COUNTERS[int(record.fields[0], 16) & ~0x3]
                value = int(record.fields[1], 16)
                if record.fields[2] != "0":
                    self.fail(f"edge {record.edge}: read of the {name} counter got PSLVERR")
                    continue
                if current is None:
                    continue
                if name in current["values"] and current["values"][name] != value:
                    self.fail(f"edge {record.edge}: {name} snapshot reads {value}, earlier {current['values'][name]} "
                              f"with no snapshot between")
                current["values"].setdefault(name, value)
        return operations

    def check_counters(self):
        operations = self.counter_operations()
        base_low = {name: 0 for name in COUNTER_NAMES}
        base_high = {name: 0 for name in COUNTER_NAMES}
        exact = 0
        compared = 0
        for operation in operations:
            edge = operation["edge"]
            if operation["kind"] == "reset":
                base_low = {name: 0 for name in COUNTER_NAMES}
                base_high = {name: 0 for name in COUNTER_NAMES}
                continue
            low, high = self.total_range(edge)
            if operation["kind"] == "clear":
                base_low, base_high = dict(low), dict(high)
                continue

            # Snapshot value against the counts the model allows at this edge
            values = operation["values"]
            is_exact = all(low[name] == high[name] and base_low[name] == base_high[name] for name in COUNTER_NAMES)
            for name in COUNTER_NAMES:
                expected_low = low[name] - base_high[name]
                expected_high = high[name] - base_low[name]
                if name in ZERO_COUNTERS:
                    expected_low = expected_high = 0
                if name not in values:
                    if is_exact:
                        self.fail(f"edge {edge}: exact snapshot of {name} is never read")
                    continue
                compared += 1
                seen = values[name]
                if not expected_low <= seen <= expected_high:
                    want = f"{expected_low}" if expected_low == expected_high else f"{expected_low} to {expected_high}"
                    self.fail(f"edge {edge}: {name} snapshot expected {want}, seen {seen}")
            if is_exact:
                exact += 1
                expected = {name: low[name] - base_low[name] for name in COUNTER_NAMES}
                self.log(f"check_ctrl: exact snapshot at edge {edge}: expected {expected}, seen {values}")
                operation["expected"] = expected

            # A clear in the same write keeps the counts after the snapshot
            if operation["clear"]:
                for name in COUNTER_NAMES:
                    seen = values.get(name)
                    if seen is None:
                        base_low[name] += max(0, low[name] - base_high[name])
                        base_high[name] = high[name]
                    else:
                        base_low[name] += seen
                        base_high[name] += seen
        wanted = int(self.trace.meta.get("ctrl_exact_snapshots", "0"))
        self.log(f"check_ctrl: {compared} counter snapshot values compared, {exact} exact, {wanted} planned exact")
        if exact < wanted:
            self.fail(f"only {exact} snapshots could be compared exactly, the test placed {wanted} in quiet stretches")
        self.operations = operations

    # Injected flips

    def find_block(self, frame_count):
        """Epoch, block index and start bit of the received block with this frame count."""
        for epoch in self.epochs:
            if epoch.result is None:
                continue
            stream = channel.words_to_stream(epoch.words)
            for index in sorted(epoch.result.starts):
                start = epoch.result.starts[index]
                if start + BLOCK_BITS > stream.size:
                    break
                row = stream[start:start + frame.N]
                counts = set()
                for copy in range(frame.FF_COPIES):
                    first = frame.AW_BITS + frame.FF_BITS * copy
                    fields, ok = frame.unpack_copy(frame.bits_to_int(row[first:first + frame.FF_BITS]))
                    if ok:
                        counts.add(fields.frame_count)
                if frame_count in counts:
                    return epoch, index, start, stream
        return None

    def check_injections(self):
        injections = []
        number = 0
        while f"inject_{number}" in self.trace.meta:
            frame_count, row, col = (int(value) for value in self.trace.meta[f"inject_{number}"].split())
            found = self.find_block(frame_count)
            if found is None:
                self.fail(f"flip {number} in frame {frame_count} is not in a received block after lock")
                number += 1
                continue
            epoch, index, start, stream = found
            value = int(stream[start + frame.N * row + col])
            injections.append((epoch, index, value))
            self.log(f"check_ctrl: flip {number}, frame {frame_count} row {row} column {col}, received block "
                     f"{index}, received bit {value}")
            number += 1
        if not number:
            return

        # Every flip is counted once, by the value of the received bit
        checked = 0
        for operation in self.operations:
            expected = operation.get("expected")
            if expected is None:
                continue
            ones = zeros = 0
            unsure = False
            for epoch, index, value in injections:
                if epoch.result is None:
                    continue
                period = block_period(epoch.result, epoch.words_before(operation["edge"]) * frame.W)
                if index + 1 <= period - PERIODS_BEHIND:
                    ones += value
                    zeros += 1 - value
                elif index + 1 <= period + PERIODS_AHEAD:
                    unsure = True
            if unsure:
                self.log(f"check_ctrl: snapshot at edge {operation['edge']} is too close to a flip to count flips")
                continue
            seen = operation["values"]
            checked += 1
            for name, want in (("corr_ones", ones), ("corr_zeros", zeros)):
                if seen.get(name) != want:
                    self.fail(f"edge {operation['edge']}: {want} flips counted in {name} expected from the received "
                              f"bits, seen {seen.get(name)}")
                if expected[name] != want:
                    self.fail(f"edge {operation['edge']}: the model counts {expected[name]} in {name}, the flips "
                              f"give {want}")
        self.log(f"check_ctrl: {number} flips, {checked} exact snapshots compared with the flip count")
        if not checked:
            self.fail("no exact snapshot could be compared with the flips")

    # Client words against the accepted words

    def check_end_to_end(self):
        if self.trace.meta.get("ctrl_end_to_end") != "1":
            return
        accepted = [int(record.fields[0], 16) for record in self.trace.records if record.kind == "A"]
        position = {}
        for index, word in enumerate(accepted):
            if word in position:
                self.fail(f"accepted word {index} repeats word {position[word]}, so words cannot be traced")
                return
            position[word] = index
        blocks_checked = words_checked = 0
        for number, epoch in enumerate(self.epochs):
            previous_end = None
            block = []
            for (word, bad, last), edge in zip(epoch.beats, epoch.beat_edges):
                block.append((word, bad, edge))
                if not last:
                    continue
                if block[0][1]:
                    previous_end = None
                else:
                    first = position.get(block[0][0])
                    if first is None:
                        self.fail(f"edge {block[0][2]}: unflagged client word is no accepted word")
                        return
                    if previous_end is not None and first != previous_end + 1:
                        self.fail(f"edge {block[0][2]}: block starts at accepted word {first}, the block before "
                                  f"ended at {previous_end}")
                    for offset, (seen, _, seen_edge) in enumerate(block):
                        if first + offset >= len(accepted) or accepted[first + offset] != seen:
                            self.fail(f"edge {seen_edge}: client word differs from accepted word {first + offset}")
                            return
                    previous_end = first + len(block) - 1
                    blocks_checked += 1
                    words_checked += len(block)
                block = []
        self.log(f"check_ctrl: {blocks_checked} unflagged blocks, {words_checked} client words equal the accepted words")
        if not blocks_checked:
            self.fail("no unflagged block to compare with the accepted words")

    # Interrupts

    def status_windows(self, reads, bit, label, required_rise, lock_rises=()):
        """Windows of rises (and falls) of an RX_STATUS bit between two reads."""
        windows = []
        for (first, old), (second, new) in zip(reads, reads[1:]):
            before = old >> bit & 1
            after = new >> bit & 1
            if before == after:
                continue
            low, high = first - EVENT_SLACK, second - 1 + EVENT_SLACK
            resets = [edge for edge in self.rx_reset_edges + self.hardware_resets if first - 2 <= edge <= second]
            if after and required_rise:
                near_lock = any(rise.low <= high and low <= rise.high for rise in lock_rises)
                windows.append(Window(low, high, not near_lock, f"{label} rises"))
            elif label == "locked":
                windows.append(Window(low, high, not resets, f"{label} falls"))
        return windows

    def delivery_windows(self):
        windows = []
        for epoch in self.epochs:
            if epoch.result is None:
                continue
            beat = 0
            for delivery in epoch.result.deliveries:
                count = len(delivery.words)
                if beat + max(count, 1) > len(epoch.beat_edges):
                    break
                if delivery.bad and count:
                    windows.append(Window(epoch.beat_edges[beat] - DELIVERY_SLACK,
                                          epoch.beat_edges[beat + count - 1] + DELIVERY_SLACK, True,
                                          f"flagged block {delivery.index}"))
                elif delivery.bad:
                    low = epoch.beat_edges[beat - 1] if beat else epoch.start
                    windows.append(Window(low - DELIVERY_SLACK, epoch.beat_edges[beat] + DELIVERY_SLACK, False,
                                          f"flagged block {delivery.index} without words"))
                beat += count
        return windows

    def check_interrupts(self):
        records = self.trace.records
        status_reads = [(record.edge, int(record.fields[1], 16)) for record in records
                        if record.kind == "R" and record.fields[2] == "0"
                        and int(record.fields[0], 16) & ~0x3 == REG_RX_STATUS]

        # The receiver leaves every reset unlocked
        status_reads = sorted(status_reads + [(epoch.start, 0) for epoch in self.epochs])
        irq_reads = [(record.edge, int(record.fields[1], 16)) for record in records
                     if record.kind == "R" and record.fields[2] == "0"
                     and int(record.fields[0], 16) & ~0x3 == REG_IRQ_STATUS]
        if not irq_reads:
            return

        # Interrupt line and enables by edge
        irq_changes = [(record.edge, int(record.fields[0])) for record in records if record.kind == "Q"]
        enable_changes = [(-1, 0)]
        clears = {bit: [-1] for bit in range(8)}
        for record in records:
            if record.kind == "H" and record.fields[0] == "0":
                enable_changes.append((record.edge, 0))
                for bit in clears:
                    clears[bit].append(record.edge)
            elif record.kind == "W" and record.fields[2] == "0":
                address = int(record.fields[0], 16) & ~0x3
                data = int(record.fields[1], 16)
                if address == REG_IRQ_ENABLE:
                    enable_changes.append((record.edge, data & IRQ_MASK))
                elif address == REG_IRQ_STATUS:
                    for bit in clears:
                        if data >> bit & 1:
                            clears[bit].append(record.edge)

        def value_at(changes, edge):
            value = None
            for change_edge, change in changes:
                if change_edge > edge:
                    break
                value = change
            return value

        # irq_o is registered from status and enables, one edge after a read sees them
        irq_checked = 0
        for edge, value in irq_reads:
            if edge + 1 > self.trace.end_edge or any(edge < reset <= edge + 1 for reset in self.hardware_resets):
                continue
            expected = int(bool(value & value_at(enable_changes, edge - 1)))
            seen = value_at(irq_changes, edge + 1)
            irq_checked += 1
            if seen != expected:
                self.fail(f"edge {edge + 1}: irq_o is {seen}, the IRQ_STATUS read at edge {edge} shows {value:02x} "
                          f"with enables {value_at(enable_changes, edge - 1):02x}")

        # Sources against the events that can set them
        lock_windows = self.status_windows(status_reads, STATUS_LOCKED, "locked", True)
        rises = [window for window in lock_windows if window.what.endswith("rises")]
        windows = {
            IRQ_RX_LOCK_CHANGE: lock_windows,
            IRQ_RX_SLIP: [],
            IRQ_RX_SWITCH_SEEN: self.status_windows(status_reads, STATUS_SWITCH_SEEN, "switch_seen", True, rises),
            IRQ_RX_CODE_DISAGREE: [window for window in self.status_windows(
                status_reads, STATUS_DISAGREE, "code_disagree", True) if window.what.endswith("rises")],
            IRQ_RX_BAD_BLOCK: self.delivery_windows(),
            IRQ_CNT_SATURATED: [],
        }
        slips = sum(epoch.final["slips"] for epoch in self.epochs if epoch.final)
        if slips:
            self.fail(f"the model finds {slips} slips, which this checker does not time for RX_SLIP")
        seen_set = 0
        for edge, value in irq_reads:
            seen_set |= value
            for bit, bit_windows in windows.items():
                last_clear = max(clear for clear in clears[bit] if clear < edge)
                state = value >> bit & 1
                if state:
                    if not any(window.high >= last_clear and window.low <= edge - 1 for window in bit_windows):
                        self.fail(f"edge {edge}: IRQ_STATUS bit {bit} is set with no event since edge {last_clear}")
                else:
                    missed = [window for window in bit_windows
                              if window.required and window.low >= last_clear and window.high <= edge - 1]
                    if missed:
                        self.fail(f"edge {edge}: IRQ_STATUS bit {bit} is clear after {missed[0].what} at edges "
                                  f"{missed[0].low} to {missed[0].high}")

        # RX_STATUS.code_disagree mirrors its status bit, so it falls only with a clear or a reset
        for (first, old), (second, new) in zip(status_reads, status_reads[1:]):
            if old >> STATUS_DISAGREE & 1 and not new >> STATUS_DISAGREE & 1:
                cleared = [edge for edge in clears[IRQ_RX_CODE_DISAGREE] + self.rx_reset_edges
                           if first - 1 <= edge <= second - 1]
                if not cleared:
                    self.fail(f"edge {second}: RX_STATUS.code_disagree falls without a clear or a reset")

        wanted = int(self.trace.meta.get("ctrl_irq_sources", "0"), 16)
        for bit in range(8):
            if wanted >> bit & 1 and not seen_set >> bit & 1:
                self.fail(f"interrupt source {bit} is never read as set")
        counts = {bit: len(bit_windows) for bit, bit_windows in windows.items()}
        self.log(f"check_ctrl: {len(irq_reads)} IRQ_STATUS reads, irq_o checked after {irq_checked}, "
                 f"event windows by source {counts}, sources seen set {seen_set:02x}")

    # RX_STATUS code and frame count against the blocks the model takes

    def check_status_blocks(self):
        if self.trace.meta.get("ctrl_rx_status_blocks") != "1":
            return
        reads = [(record.edge, int(record.fields[1], 16)) for record in self.trace.records
                 if record.kind == "R" and record.fields[2] == "0"
                 and int(record.fields[0], 16) & ~0x3 == REG_RX_STATUS]
        compared = 0
        for number, epoch in enumerate(self.epochs):
            inside = [(edge, value) for edge, value in reads if epoch.start <= edge - 1 <= epoch.end]
            if inside:
                compared += self.status_epoch(number, epoch, inside)
        if not compared:
            self.fail("no RX_STATUS read could be compared with the blocks of the model")

    def status_epoch(self, number, epoch, reads):
        """Match every read to the latest block or the one before it, and return the reads matched."""
        label = f"receive epoch {number}"
        framing = getattr(epoch.result, "framing", None)
        if framing is None or not framing.takes():
            self.fail(f"{label}: the model takes no block, so RX_STATUS cannot be compared")
            return 0
        if any(text.startswith("loss") for _, text in framing.events):
            self.fail(f"{label}: the model declares a loss of lock, which the RX_STATUS block check does not follow")
            return 0
        takes = framing.takes()
        starts = [epoch.word_edge(take.start // frame.W) for take in takes]

        def fields_of(index):
            if index < 0:
                return 0, 0
            return takes[index].code, takes[index].frame_count

        def name(index):
            if index < 0:
                return "the reset value (no block taken)"
            take = takes[index]
            return (f"block {index} (T{3 + take.code}, frame {take.frame_count}, start word at edge "
                    f"{starts[index]})")

        # Match each read, moving forward block by block
        mixed = []
        previous = None
        for edge, value in reads:
            locked = value >> STATUS_LOCKED & 1
            seen = (value >> STATUS_CODE & 1, value >> STATUS_COUNT_LSB)
            passes = value >> STATUS_PASSES_LSB & PASSES_MASK
            latest = bisect_right(starts, edge - 1) - 1
            allowed = [index for index in (latest, latest - 1) if index >= -1]
            matches = [index for index in allowed if fields_of(index) == seen]
            if previous is not None:
                matches = [index for index in matches if index >= previous[1]] or matches
            if not matches:
                mixed.append((edge, value, seen, allowed))
                continue
            index = matches[0]
            if locked != (index >= 0):
                self.fail(f"edge {edge}: RX_STATUS {value:08x} reads locked {locked} with {name(index)}")
            if previous is not None and index < previous[1]:
                self.fail(f"edge {edge}: RX_STATUS moves back from {name(previous[1])} to {name(index)}")
            elif previous is not None and index > previous[1] + 1 and edge - previous[0] < PERIOD_MIN_EDGES:
                self.fail(f"edge {edge}: RX_STATUS moves from {name(previous[1])} at edge {previous[0]} to "
                          f"{name(index)}, skipping a block")
            if latest < 0 and passes != 0:
                self.fail(f"edge {edge}: RX_STATUS passes in effect {passes} before the first block starts")
            elif latest >= 2 and passes != epoch.passes:
                self.fail(f"edge {edge}: RX_STATUS passes in effect {passes}, RX_PASSES is {epoch.passes}")
            elif passes not in (0, epoch.passes):
                self.fail(f"edge {edge}: RX_STATUS passes in effect {passes} after the lock block, "
                          f"RX_PASSES is {epoch.passes}")
            previous = (edge, index)

        for edge, value, seen, allowed in mixed[:STATUS_REPORTS]:
            self.fail(f"edge {edge}: RX_STATUS {value:08x} shows T{3 + seen[0]} with frame count {seen[1]}, "
                      f"expected the code and count of {' or '.join(name(index) for index in allowed)}")
        self.log(f"check_ctrl: {label}: {len(reads)} RX_STATUS reads against {len(takes)} blocks of the model, "
                 f"{len(mixed)} show a code and frame count of no single block")
        if len(mixed) > STATUS_REPORTS:
            self.fail(f"{label}: {len(mixed)} RX_STATUS reads show a code and frame count of no single block, "
                      f"first at edge {mixed[0][0]}, last at edge {mixed[-1][0]}")
        self.status_reach(label, takes, starts, reads)
        return len(reads) - len(mixed)

    def status_reach(self, label, takes, starts, reads):
        """Reads near every block start inside a run of back-to-back reads, in both codes and across a switch."""
        edges = [edge for edge, _ in reads]
        runs = []
        for edge in edges:
            if runs and edge - runs[-1][1] <= RUN_GAP_EDGES:
                runs[-1][1] = edge
            else:
                runs.append([edge, edge])
        self.log(f"check_ctrl: {label}: {len(runs)} runs of RX_STATUS reads, "
                 f"{sum(1 for first, last in runs if last - first > PERIOD_MIN_EDGES)} over a block period or more")

        # Count the reads after each covered block start by their distance from it
        offsets = {offset: 0 for offset in range(1, NEAR_START_EDGES + 1)}
        covered = {0: 0, 1: 0}
        switches = 0
        for index, start in enumerate(starts):
            if not any(first <= start and start + NEAR_START_EDGES <= last for first, last in runs):
                continue
            take = takes[index]
            low = bisect_right(edges, start)
            near = [edge - start for edge in edges[low:bisect_right(edges, start + NEAR_START_EDGES)]]
            for offset in near:
                offsets[offset] += 1
            covered[take.code] += 1
            switch = index > 0 and takes[index - 1].code != take.code
            switches += switch
            what = ", the first in its code" if switch else ""
            self.log(f"check_ctrl: {label}: block {index} (T{3 + take.code}, frame {take.frame_count}{what}) starts "
                     f"at edge {start}, {len(near)} reads in the {NEAR_START_EDGES} edges after it, at "
                     f"{' '.join(f'+{offset}' for offset in near)}")
            if not near:
                self.fail(f"{label}: no RX_STATUS read in the {NEAR_START_EDGES} edges after the start of block "
                          f"{index} at edge {start}, inside a run of back-to-back reads")
        self.log(f"check_ctrl: {label}: block starts inside runs: {covered[0]} in T3, {covered[1]} in T4, "
                 f"{switches} at a switch, reads by edges after the start {offsets}")
        for code, count in covered.items():
            if not count:
                self.fail(f"{label}: no block start in T{3 + code} inside a run of back-to-back RX_STATUS reads")
        if not switches:
            self.fail(f"{label}: no code switch inside a run of back-to-back RX_STATUS reads")
        missed = [offset for offset, count in offsets.items() if not count]
        if missed:
            self.fail(f"{label}: no RX_STATUS read lands {', '.join(f'+{offset}' for offset in missed)} edges after "
                      f"a block start")
