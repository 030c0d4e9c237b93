# Simulation trace reader and writer

import re
from dataclasses import dataclass, field

HEX512 = re.compile(r"^[0-9a-f]{128}$")
HEX32 = re.compile(r"^[0-9a-f]{8}$")
HEX_ADDR = re.compile(r"^[0-9a-f]{3}$")
EDGE = re.compile(r"^[0-9]+$")
BIT = re.compile(r"^[01]$")
COUNT = re.compile(r"^[0-9]+$")

# Field checks of every record kind after the edge
LAYOUT = {
    "H": (BIT,),
    "A": (HEX512,),
    "L": (HEX512,),
    "W": (HEX_ADDR, HEX32, BIT),
    "R": (HEX_ADDR, HEX32, BIT),
    "I": (HEX512,),
    "X": (HEX512, BIT, BIT),
    "Q": (BIT,),
    "S": (BIT,),
    "P": (COUNT, COUNT),
    "K": (COUNT,),
    "E": (),
}


class TraceError(Exception):
    pass


@dataclass
class Record:
    kind: str
    edge: int
    fields: tuple
    line: int


@dataclass
class Trace:
    meta: dict = field(default_factory=dict)
    records: list = field(default_factory=list)
    end_edge: int = -1

    def of_kind(self, kind):
        return [record for record in self.records if record.kind == kind]

    @property
    def name(self):
        return self.meta.get("test", "unnamed")


def parse_text(text):
    trace = Trace()
    lines = text.split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    for number, line in enumerate(lines, start=1):
        if trace.end_edge >= 0:
            raise TraceError(f"line {number}: record after the E line: {line[:60]!r}")
        parts = line.split(" ")
        kind = parts[0]
        if kind == "M":
            if len(parts) < 3 or not parts[1]:
                raise TraceError(f"line {number}: malformed M line: {line[:60]!r}")
            trace.meta[parts[1]] = " ".join(parts[2:])
            continue
        layout = LAYOUT.get(kind)
        if layout is None or len(parts) != len(layout) + 2 or not EDGE.match(parts[1]):
            raise TraceError(f"line {number}: cannot parse {line[:60]!r}")
        for pattern, value in zip(layout, parts[2:]):
            if not pattern.match(value):
                raise TraceError(f"line {number}: bad field {value[:20]!r} in {line[:60]!r}")
        edge = int(parts[1])
        if kind == "E":
            trace.end_edge = edge
            continue
        trace.records.append(Record(kind, edge, tuple(parts[2:]), number))
    if trace.end_edge < 0:
        raise TraceError("trace is truncated, no E line")
    last = max((record.edge for record in trace.records), default=0)
    if last > trace.end_edge:
        raise TraceError(f"record at edge {last} after the end edge {trace.end_edge}")
    trace.records.sort(key=lambda record: (record.edge, record.line))
    return trace


def parse_file(path):
    with open(path, "r", encoding="ascii", errors="replace") as handle:
        return parse_text(handle.read())


def hex512(value):
    return format(value, "0128x")


def format_record(kind, edge, *values):
    return " ".join([kind, str(edge), *values])


def run_checker(name, checker_class, argv, shown=5):
    # Judge the trace in one simulation folder and print the verdict
    import pathlib
    import time
    import traceback

    if len(argv) != 2:
        print(f"usage: {name}.py <directory holding trace.txt>")
        print("TEST FAILED")
        return 2
    path = pathlib.Path(argv[1]) / "trace.txt"
    start = time.time()
    print(f"{name}: reading {path}", flush=True)
    try:
        failures = checker_class(parse_file(path)).run()
    except (OSError, TraceError) as error:
        print(f"{name}: {error}")
        print("TEST FAILED")
        return 1
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        return 1

    for text in failures[:shown]:
        print(text)
    if len(failures) > shown:
        print(f"{name}: {len(failures) - shown} more failures")
    print(f"{name}: {len(failures)} failures in {time.time() - start:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0
