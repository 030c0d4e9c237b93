# Transmit trace checker

from collections import defaultdict

from . import frame
from .trace import hex512
from .tx import (
    LINE_FORBIDDEN,
    LINE_OPTIONAL,
    LINE_REQUIRED,
    REGISTER_NAMES,
    TxModel,
    build_line_words,
)

MAX_REPORTS = 8


def _bit_list(difference, limit=8):
    found = []
    index = 0
    while difference and len(found) < limit:
        if difference & 1:
            found.append(index)
        difference >>= 1
        index += 1
    return found


class TxCheck:
    def __init__(self, trace, log=print):
        self.trace = trace
        self.log = log
        self.failures = []
        self.lines_checked = 0
        self.reads_checked = 0

    def fail(self, text):
        self.failures.append(text)

    def run(self):
        trace = self.trace
        self.log(f"check_tx: test {trace.name}, {len(trace.records)} records up to edge {trace.end_edge}")
        if not trace.of_kind("L"):
            self.fail("trace has no L lines")
            return self.failures
        heads = trace.of_kind("H")
        if not heads or heads[0].fields[0] != "0":
            self.fail("trace does not begin with rst_ni low (first H line must read 0)")
            return self.failures

        events = defaultdict(list)
        for record in trace.records:
            events[record.edge].append(record)

        # Replay every edge through the model
        model = TxModel()
        rst_high = None
        seen_lines = []
        for edge in range(trace.end_edge + 1):
            records = events.get(edge, ())
            accepts, writes, reads, lines = [], [], [], []
            low_here = pulse = False
            for record in records:
                if record.kind == "H":
                    rst_high = record.fields[0] == "1"
                    low_here = low_here or not rst_high
                    pulse = rst_high and low_here
                elif record.kind == "A":
                    accepts.append(int(record.fields[0], 16))
                elif record.kind == "W":
                    writes.append((int(record.fields[0], 16) & ~3, int(record.fields[1], 16), record.fields[2] == "1"))
                elif record.kind == "R":
                    reads.append(record)
                elif record.kind == "L":
                    lines.append(record)
            if rst_high is None:
                if records:
                    self.fail(f"edge {edge}: record before the first H line")
                continue

            # Clear the model for a reset pulse between two edges, traced as a low and a high H line
            # at the edge after it, which no edge samples low
            if pulse:
                model.step(edge, False)
            self._check_line(model, edge, rst_high, lines, seen_lines)
            for record in reads:
                self._check_read(model, edge, rst_high, record)
            model.step(edge, rst_high, accepts, writes)

        for edge, text in model.errors:
            self.fail(f"edge {edge}: {text}")

        # Encode every frame and compare the sampled words
        self.log(f"check_tx: replayed {trace.end_edge + 1} edges, {len(model.frames)} frames committed")
        build_line_words(model.frames)
        mismatches = 0
        for edge, tx_frame, word, seen in seen_lines:
            expected = tx_frame.line_words[word]
            self.lines_checked += 1
            if expected != seen:
                mismatches += 1
                if mismatches <= MAX_REPORTS:
                    self._report_line(edge, tx_frame, word, expected, seen)
        if mismatches > MAX_REPORTS:
            self.fail(f"{mismatches} line words differ in all")
        self.log(f"check_tx: compared {self.lines_checked} line words and {self.reads_checked} register reads")
        return self.failures

    def _check_line(self, model, edge, rst_high, lines, seen_lines):
        kind, tx_frame, word = model.line_at(edge) if rst_high else (LINE_FORBIDDEN, None, None)
        if kind == LINE_REQUIRED and edge == self.trace.end_edge:
            kind = LINE_OPTIONAL
        if len(lines) > 1:
            self.fail(f"edge {edge}: {len(lines)} L lines at one edge")
        if kind == LINE_REQUIRED and not lines:
            self.fail(f"edge {edge}: tx_line_valid_o low, expected frame {tx_frame.index} word {word}")
        elif kind == LINE_FORBIDDEN and lines:
            self.fail(f"edge {edge}: tx_line_valid_o high while no line word is due")
        elif lines:
            seen_lines.append((edge, tx_frame, word, int(lines[0].fields[0], 16)))

    def _check_read(self, model, edge, rst_high, record):
        address = int(record.fields[0], 16) & ~3
        seen = int(record.fields[1], 16)
        name = REGISTER_NAMES.get(address, f"0x{address:03x}")
        if not rst_high or model.hw_in_reset:
            self.fail(f"edge {edge}: APB read of {name} completed during hardware reset")
            return
        expected = model.read_value(address)
        if expected is None:
            return
        value, mask = expected
        self.reads_checked += 1
        if record.fields[2] != "0":
            self.fail(f"edge {edge}: read of {name} got PSLVERR")
        if (value ^ seen) & mask:
            bits = _bit_list((value ^ seen) & mask)
            self.fail(
                f"edge {edge}: read of {name} expected 0x{value & mask:08x} seen 0x{seen & mask:08x}"
                f" (mask 0x{mask:08x}, differing bits {bits})"
            )

    def _report_line(self, edge, tx_frame, word, expected, seen):
        bits = _bit_list(expected ^ seen)
        places = ", ".join(
            f"{bit} (row {(frame.W * word + bit) // frame.N} col {(frame.W * word + bit) % frame.N})" for bit in bits
        )
        fields = tx_frame.fields
        self.fail(
            f"test {self.trace.name}: edge {edge}, frame {tx_frame.index} (count {fields.frame_count}, "
            f"code T{3 + fields.code}), word {word}\n"
            f"  expected {hex512(expected)}\n"
            f"  seen     {hex512(seen)}\n"
            f"  first differing bits {places}"
        )
