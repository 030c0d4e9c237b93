#!/usr/bin/env python3
# Decode loop trace checker

import json
import pathlib
import sys
from collections import defaultdict

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import frame, gf  # noqa: E402
from plm_model.window import RxBlock, WindowDecoder, pair_syndromes  # noqa: E402

N = frame.N
M = gf.M
HALF = N // 2
GROUP = 8
GROUPS = N // GROUP
FLIP_BYTE = 8
BLOCK_SLOTS = 8
PAIR_SLOTS = 8
PERIOD = frame.WORDS
MAX_REPORTED = 5

# The deframer takes its verdict 11 cycles after the boundary on a continuous line, and records
# the summary one cycle after it arrives
SUMMARY_LIMIT = 10

# Fields of a pass record, in the order the testbench writes them
PASS_FIELDS = ("end", "last_issue", "hold", "extra", "skipped", "late", "summary", "router_fifo", "store_fifo",
               "flip_fifo")


def pack(syn):
    syn = syn.astype(np.int64)
    return syn[:, 0] | syn[:, 1] << M | syn[:, 2] << 2 * M | syn[:, 3] << 3 * M


def pair_newer(period, slot):
    return period - (period - slot) % PAIR_SLOTS


class Trace:
    def __init__(self, path):
        self.stimulus = None
        self.flips = defaultdict(list)
        self.summaries = defaultdict(list)
        self.store = defaultdict(dict)
        self.busy_at_dump = {}
        self.stats = {}
        self.coverage = {}
        self.errors = []
        self.complete = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "stimulus":
                self.stimulus = fields[1]
            elif kind == "F" and len(fields) == 6:
                self.flips[int(fields[1])].append(
                    (int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5], 16)))
            elif kind == "D" and len(fields) == 6:
                self.summaries[int(fields[1])].append(tuple(int(value) for value in fields[2:6]))
            elif kind == "S" and len(fields) == 3 + N:
                self.store[int(fields[1])][int(fields[2])] = [int(value, 16) for value in fields[3:]]
            elif kind == "B" and len(fields) == 3:
                self.busy_at_dump[int(fields[1])] = int(fields[2])
            elif kind == "P" and len(fields) == 2 + len(PASS_FIELDS):
                self.stats[int(fields[1])] = dict(zip(PASS_FIELDS, (int(value) for value in fields[2:])))
            elif kind == "C" and len(fields) == 3:
                self.coverage[fields[1]] = int(fields[2])
            elif kind == "E":
                self.errors.append(line)
            elif kind == "END" and len(fields) == 1:
                self.complete = True
            else:
                raise ValueError(f"line {number} not understood: {line}")


class CellRecorder(WindowDecoder):
    """Window decoder that keeps the cells each codeword flips, in issue order."""

    def __init__(self, passes):
        super().__init__(passes)
        self.codeword_cells = []

    def decode_pair(self, older, newer, codewords=None):
        _, positions = gf.decode(pair_syndromes(older, newer)[:codewords], newer.code)
        for codeword, places in enumerate(positions):
            cells = set()
            for place in (int(value) for value in places if value >= 0):
                if place < N:
                    cells.add((older.index, place, codeword))
                else:
                    cells.add((newer.index, codeword, place - N))
            self.codeword_cells.append(cells)
        return super().decode_pair(older, newer, codewords)


def fitting_prefixes(codeword_cells, made):
    """Group counts whose prefix of the pass flips exactly the given cells."""
    fits = [0] if not made else []
    net = set()
    for index, cells in enumerate(codeword_cells):
        net ^= cells
        if (index + 1) % GROUP == 0 and net == made:
            fits.append((index + 1) // GROUP)
    return fits


def describe(fits):
    if not fits:
        return "no prefix"
    if len(fits) == 1:
        return f"a prefix of {fits[0]} groups"
    return f"prefixes of {fits[0]} to {fits[-1]} groups ({len(fits)} lengths)"


def block_of_slot(period, slot):
    for index in range(period - BLOCK_SLOTS + 1, period + 1):
        if index % BLOCK_SLOTS == slot:
            return index
    raise AssertionError("no block for slot")


def main():
    out = pathlib.Path(sys.argv[1])
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= 40:
            print(f"  FAIL {text}", flush=True)

    try:
        trace = Trace(out / "trace.txt")
    except (OSError, ValueError) as error:
        print(f"trace not readable: {error}")
        print("TEST FAILED")
        return 1
    if trace.stimulus is None or not trace.complete:
        print("trace is incomplete")
        print("TEST FAILED")
        return 1
    folder = (out / trace.stimulus).resolve().parent
    expected = np.load(folder / "expected.npz")
    meta = json.loads((folder / "meta.json").read_text())
    codes = [int(code) for code in expected["codes"]]
    passes = [int(value) for value in expected["passes"]]
    marked = {int(index) for index in expected["marked"]}
    count = len(codes)
    print(f"checking {count} periods from {folder}", flush=True)

    model_flips = defaultdict(set)
    for period, block, row, column in expected["flips"]:
        model_flips[int(period)].add((int(block), int(row), int(column)))

    data = {index - 1: bits.copy() for index, bits in enumerate(expected["received"])}

    def pair_marked(newer):
        return newer - 1 < -1 or (newer - 1) in marked or newer in marked

    def nonzero_codewords(newer):
        syn = gf.syndromes(frame.codewords(data[newer - 1], data[newer]))
        return int((~gf.syndrome_zero(syn, codes[newer])).sum())

    def window_decoder(period, recorder=False):
        decoder = (CellRecorder if recorder else WindowDecoder)(passes[period])
        for index in range(period - passes[period] - 1, period):
            if index in data:
                decoder.blocks[index] = RxBlock(index, data[index].copy(), codes[max(index, 0)], index in marked)
        return decoder

    def model_pass(period, codewords):
        decoder = window_decoder(period)
        decoder.run_pass(period, codewords)
        flips = set()
        for index, block in decoder.blocks.items():
            for row, column in zip(*np.nonzero(block.bits ^ data[index])):
                flips.add((index, int(row), int(column)))
        return flips

    # The data equals the generator's until a pass flips other bits, after a skip or a fault
    on_model_path = True
    compared = 0
    cross_checked = 0
    prefix_fits = 0
    prefix_misfits = []
    skips_past_marked = 0
    stores_compared = 0
    flips_total = 0
    repeated = 0
    late_dumps = 0
    for period in range(count):
        if period not in trace.stats:
            fail(f"period {period}: no pass statistics")
            continue
        print(f"period {period}: {len(trace.flips.get(period, []))} flip entries, "
              f"pass ends at cycle {trace.stats[period]['end']}, {trace.stats[period]['skipped']} groups skipped",
              flush=True)

        # Summaries of the departing and draining pairs before this period's pass
        reports = trace.summaries.get(period, [])
        if len(reports) != 1:
            fail(f"period {period}: {len(reports)} summaries")
        else:
            nonzero, failed, draining_nonzero, delay = reports[0]
            departing = period - 6
            if departing >= 0:
                count_nonzero = nonzero_codewords(departing)
                want = (int(count_nonzero != 0), 0 if pair_marked(departing) else count_nonzero)
                if (nonzero, failed) != want:
                    fail(f"period {period}: departing pair {departing} (nonzero, failed) {(nonzero, failed)}, "
                         f"expected {want}")
                if on_model_path and not pair_marked(departing):
                    model_failed = int(expected["failed"][period])
                    if model_failed != want[1]:
                        fail(f"period {period}: model counts {model_failed} failed codewords, data gives {want[1]}")
            draining = period - 7
            if draining >= 0:
                want_draining = int(nonzero_codewords(draining) != 0)
                if draining_nonzero != want_draining:
                    fail(f"period {period}: draining pair {draining} nonzero {draining_nonzero}, "
                         f"expected {want_draining}")
            if delay > SUMMARY_LIMIT:
                fail(f"period {period}: summary {delay} cycles after the boundary, limit {SUMMARY_LIMIT}")

        # Net flips of the pass
        # A miscorrection can be undone later in the same pass, so a bit may flip twice.
        counts = defaultdict(int)
        for slot, halfrow, byte, mask in trace.flips.get(period, []):
            block = block_of_slot(period, slot)
            row, half = divmod(halfrow, 2)
            for bit in range(FLIP_BYTE):
                if mask >> bit & 1:
                    counts[(block, row, half * HALF + FLIP_BYTE * byte + bit)] += 1
        made = {cell for cell, times in counts.items() if times % 2}
        repeated += sum(1 for times in counts.values() if times > 1)
        flips_total += sum(counts.values())
        outside = sorted(cell for cell in made if cell[0] not in data or cell[1] >= N or cell[2] >= N)
        if outside:
            fail(f"period {period}: {len(outside)} flips outside the window {outside[:MAX_REPORTED]}")
            made -= set(outside)

        # Model pass over the issued prefix of the groups, from the data as the unit left it
        skipped = trace.stats[period]["skipped"]
        groups = GROUPS * len(window_decoder(period).pass_pairs(period))
        if skipped > groups:
            fail(f"period {period}: {skipped} groups skipped, the pass holds {groups}")
        issued = max(0, groups - skipped)
        own = model_pass(period, GROUP * issued)
        compared += 1
        missing = sorted(own - made)
        extra = sorted(made - own)
        if missing or extra:
            fail(f"period {period}: {len(missing)} model flips missing {missing[:MAX_REPORTED]}, "
                 f"{len(extra)} extra {extra[:MAX_REPORTED]}, {issued} of {groups} groups issued")

        # Confirm that the flips of a cut pass fit the prefix that the skip count gives
        if skipped or missing or extra:
            recorder = window_decoder(period, recorder=True)
            recorder.run_pass(period)
            fits = fitting_prefixes(recorder.codeword_cells, made)
            if issued in fits:
                prefix_fits += 1
            else:
                prefix_misfits.append(period)
            passed_over = sum(1 for newer in range(period - passes[period], period)
                              if newer >= 0 and pair_marked(newer))
            if skipped and passed_over:
                skips_past_marked += 1
            print(f"period {period}: {skipped} of {groups} groups skipped, {passed_over} marked pairs passed over, "
                  f"the flips fit {describe(fits)}", flush=True)

        # Cross-check the own pass with the generator's while the data is still the same
        if on_model_path and not skipped:
            cross_checked += 1
            if own != model_flips[period]:
                fail(f"period {period}: the checker's pass gives {len(own)} flips, the generator's "
                     f"{len(model_flips[period])}")
        on_model_path = on_model_path and made == model_flips[period]

        # Apply the flips
        for block, row, column in made:
            data[block][row, column] ^= 1

        # Stored syndromes against the data plus the flips so far
        # A pass still in flight at the last edge of its period has not written all of its
        # groups, so its store image is left out and the pass counted.
        if period not in trace.busy_at_dump:
            fail(f"period {period}: no store image")
        elif trace.busy_at_dump[period]:
            late_dumps += 1
            print(f"period {period}: pass still in flight at the last edge, store not compared")
        else:
            stores_compared += 1
            image = trace.store.get(period, {})
            for slot in range(PAIR_SLOTS):
                newer = pair_newer(period, slot)
                if newer == period or newer < 0:
                    continue
                stored = image.get(slot)
                if stored is None:
                    fail(f"period {period}: no store image of slot {slot}")
                    continue
                want = pack(gf.syndromes(frame.codewords(data[newer - 1], data[newer])))
                wrong = np.nonzero(np.array(stored, dtype=np.int64) != want)[0]
                if wrong.size:
                    fail(f"period {period}: pair {newer} (slot {slot}) has {wrong.size} wrong entries, "
                         f"first codewords {wrong[:MAX_REPORTED].tolist()}")

    for line in trace.errors:
        fail(line)

    # Pass statistics
    stats = [trace.stats[period] for period in sorted(trace.stats)]
    ends = [entry["end"] for entry in stats]
    issues = [entry["last_issue"] for entry in stats]
    skipped = sum(entry["skipped"] for entry in stats)
    late = sum(entry["late"] for entry in stats)
    delays = [entry["summary"] for entry in stats]
    print(f"flips checked: {flips_total} bits over {count} passes, {compared} compared with the model, "
          f"{repeated} bits flipped more than once in a pass")
    print(f"own pass cross-checked with the generator's in {cross_checked} passes, data "
          f"{'still equal to' if on_model_path else 'apart from'} the generator's at the end")
    print(f"passes with skipped groups or wrong flips: {prefix_fits} fit the issued prefix, "
          f"{len(prefix_misfits)} do not {prefix_misfits[:MAX_REPORTED]}, "
          f"{skips_past_marked} skip groups after passing over a marked pair")
    print(f"store compared at {stores_compared} boundaries, {late_dumps} left out for a pass in flight")
    print(f"latest pass end: cycle {max(ends)} of {PERIOD}, latest issue: cycle {max(issues)}")
    print(f"router hold cycles: at most {max(entry['hold'] for entry in stats)} in a pass, "
          f"extra cycles: at most {max(entry['extra'] for entry in stats)} in a pass")
    print(f"deepest router input FIFO {max(entry['router_fifo'] for entry in stats)}, "
          f"store bank FIFO {max(entry['store_fifo'] for entry in stats)}, "
          f"flip FIFO {max(entry['flip_fifo'] for entry in stats)}")
    print(f"summaries at most {max(delays)} cycles after the boundary, limit {SUMMARY_LIMIT}")
    print(f"skipped groups: {skipped}, late passes: {late}")
    for name, value in sorted(trace.coverage.items()):
        print(f"coverage {name}: {value}")
    if meta["require_no_skip"]:
        if skipped:
            fail(f"{skipped} groups skipped where none may be")
        if late or late_dumps:
            fail(f"{late} late passes and {late_dumps} passes in flight at the boundary where none may be")
    if meta.get("require_no_late") and (late or late_dumps):
        fail(f"{late} late passes and {late_dumps} passes in flight at the boundary where none may be")
    if meta.get("require_skip_past_marked") and not skips_past_marked:
        fail("no pass skips groups after passing over a marked pair")
    for name in meta["coverage"]:
        if name not in trace.coverage:
            fail(f"coverage point {name} is not reported by the testbench")
        elif trace.coverage[name] == 0:
            fail(f"coverage point {name} never hit")

    print(f"{len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
