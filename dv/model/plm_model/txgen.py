# Transmit trace writer for checker self-tests

from dataclasses import dataclass, field

from . import tx
from .trace import format_record, hex512


@dataclass
class TxStimulus:
    end_edge: int
    resets: dict = field(default_factory=dict)
    offers: object = None
    apb: dict = field(default_factory=dict)
    name: str = "tx_selftest"
    seed: int = 1


def write_trace(stimulus):
    """Drive the transmit model with a stimulus and return the trace lines."""
    model = tx.TxModel()
    records = [format_record("M", "test", stimulus.name), format_record("M", "seed", str(stimulus.seed))]
    lines = []
    rst_high = None
    for edge in range(stimulus.end_edge + 1):
        if edge in stimulus.resets:
            rst_high = bool(stimulus.resets[edge])
            records.append(format_record("H", edge, "1" if rst_high else "0"))

        # Line word due at this edge
        if rst_high:
            kind, tx_frame, word = model.line_at(edge)
            if kind != tx.LINE_FORBIDDEN:
                lines.append((len(records), edge, tx_frame, word))
                records.append(None)

        # Client word if the FIFO can take it
        accepts = []
        if rst_high and model.tready() and stimulus.offers is not None:
            word = stimulus.offers(edge)
            if word is not None:
                accepts.append(word)
                records.append(format_record("A", edge, hex512(word)))

        # One APB access
        writes = []
        access = stimulus.apb.get(edge)
        if access is not None:
            kind, address, data = access
            if kind == "W":
                writes.append((address, data, False))
                records.append(format_record("W", edge, f"{address:03x}", f"{data:08x}", "0"))
            else:
                expected = model.read_value(address)
                value = expected[0] if expected is not None else 0
                records.append(format_record("R", edge, f"{address:03x}", f"{value:08x}", "0"))

        model.step(edge, rst_high, accepts, writes)

    tx.build_line_words(model.frames)
    for index, edge, tx_frame, word in lines:
        records[index] = format_record("L", edge, hex512(tx_frame.line_words[word]))
    records.append(format_record("E", stimulus.end_edge))
    return records, model
