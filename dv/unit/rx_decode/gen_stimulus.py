#!/usr/bin/env python3
# Decode loop stimulus and model expectations

import argparse
import json
import math
import pathlib
import re
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "corr_router"))

from plm_model import channel, frame, gf  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.window import RxBlock, WindowDecoder  # noqa: E402
from router_ref import bank_codewords, store_bank, store_codeword, store_row  # noqa: E402

N = frame.N
M = gf.M
CODES = {"t3": [gf.CODE_T3], "t4": [gf.CODE_T4], "mixed": [gf.CODE_T3, gf.CODE_T4]}
ROOT = pathlib.Path(__file__).resolve().parents[3]
DECODE_PKG = ROOT / "rtl" / "rx" / "plm_rx_decode_pkg.sv"

# Store and window banks, and the pass budget of the decode loop
STORE_BANKS = 32
FLIP_BANKS = 32
GROUPS = N // 8
PERIOD = frame.WORDS
PAIR_DRAIN = 23
PASS_SLACK = 10

# Blocks that carry the planted patterns and the periods left without a pass
DIRECTED_BLOCKS = {
    "pair_boundary": 8,
    "late_updates": 11,
    "same_cycle": 14,
    "consecutive": 17,
    "bank_overflow": 20,
    "burst": 23,
    "arrival_meets": 27,
    "many_halfrows": 31,
    "window_overflow": 5,
}
NO_PASS_AFTER = ("pair_boundary", "late_updates")
DIRECTED_COVERAGE = [
    "update_merge",
    "bank_overflow",
    "flip_overflow",
]


def transmit(codes, rng):
    encoder = frame.Encoder()
    blocks = []
    for index, code in enumerate(codes):
        slots = frame.SLOTS[code]
        words = [int.from_bytes(rng.bytes(64), "little") for _ in range(slots)]
        fields = FrameFields(frame_count=index, code=code, next_code=code, prev_words=slots)
        blocks.append(encoder.encode(fields, words))
    return blocks


def overload(t, row, columns, spare):
    """Errors in one row so that its row codeword fails: the given columns plus spares up to t + 1."""
    cells = [(row, column) for column in columns]
    for column in spare:
        if len(cells) > t:
            break
        cells.append((row, column))
    return cells


def plant(received, codes, rng):
    """Directed error patterns, each in its own block. Returns the periods without a pass."""
    no_pass = set()
    for name, block in DIRECTED_BLOCKS.items():
        t = gf.T_OF_CODE[codes[block]]
        bits = received[block]
        cells = []
        if name == "pair_boundary":
            # Group 59 of the older pair fixes bits read by group 0 of the next pair
            cells = [(472 + lane, lane) for lane in range(8)]
        elif name == "late_updates":
            # Several late codewords of the older pair update codeword 0 of the next pair
            cells = [(row, 0) for row in (456, 464, 472, 479)]
        elif name == "same_cycle":
            # Two decoders of one group update one codeword of the older pair
            cells = overload(t, 100, [80, 81], [200, 330, 410, 20])
        elif name == "consecutive":
            # One codeword gets an update in five consecutive groups
            cells = overload(t, 200, [120, 128, 136, 144, 152], [])
        elif name == "bank_overflow":
            # Sixteen updates of one group land on 15 entries of bank 5, two per decoder
            columns = {}
            for lane in range(8):
                for index in (lane, lane + 7):
                    columns.setdefault(index, []).append(240 + lane)
            rows = bank_codewords(5)
            for index, hit in sorted(columns.items()):
                spare = [20 + index, 60 + index, 350 + index, 420 + index]
                cells += overload(t, rows[index], hit, spare)
        elif name == "window_overflow":
            # The same sixteen corrections on rows of one residue mod 32, so their flips share a
            # window bank while their updates spread over 15 store banks
            columns = {}
            for lane in range(8):
                for index in (lane, lane + 7):
                    columns.setdefault(index, []).append(240 + lane)
            for index, hit in sorted(columns.items()):
                spare = [20 + index, 60 + index, 350 + index, 420 + index]
                cells += overload(t, 5 + 32 * index, hit, spare)
        elif name == "burst":
            # A random 512-bit run inside one line word
            start = 480 * 300 + 17
            flat = channel.burst(bits.reshape(-1), start, 512, seed=int(rng.integers(1 << 30)))
            received[block] = flat.reshape(N, N)
        elif name == "arrival_meets":
            # Row corrections of the newest pair that land on rows arriving at the same time
            for group in range(0, 60, 2):
                row = 8 * group + group % 8
                column = int(round(337 + 1.067 * group)) + (group // 2) % 5 - 2
                cells.append((row, column))
        elif name == "many_halfrows":
            # One group corrects two bits in each half of eight rows
            cells = [(160 + lane, column) for lane in range(8) for column in (10 + lane, 300 + lane)]
        for row, column in cells:
            received[block][row, column] ^= 1
        if name in NO_PASS_AFTER:
            no_pass.add(block + 1)
    return no_pass


def thin(bits, sent, keep, budget, seed):
    """Clear random errors outside the cells in keep until the block holds no more than budget."""
    errors = np.argwhere((bits != sent) & ~keep)
    allowed = max(0, budget - int((bits != sent)[keep].sum()))
    if len(errors) > allowed:
        rng = np.random.default_rng(seed)
        for row, column in errors[rng.permutation(len(errors))[allowed:]]:
            bits[row, column] ^= 1
    return min(len(errors), allowed)


def plant_dense(received, sent, codes, block, groups, last, banks, split, budget):
    """t errors a codeword in the first and last groups of a pair, all crossing into the given banks.

    The errors of a row take turns over the banks. With split, half of each codeword's errors
    move into its column of the older block, in rows of the same banks. Random errors in the
    rest of both blocks are thinned to keep each block within the budget.
    """
    t = gf.T_OF_CODE[codes[block]]
    codewords = list(range(8 * groups)) + list(range(N - 8 * last, N))
    in_row = t - t // 2 if split else t
    in_column = t - in_row
    lines = [bank_codewords(bank) for bank in banks]
    newer = received[block]
    older = received[block - 1]
    newer[codewords] = sent[block][codewords]
    if split:
        older[:, codewords] = sent[block - 1][:, codewords]
    for codeword in codewords:
        for error in range(in_row):
            choices = lines[error % len(lines)]
            newer[codeword, choices[(codeword * in_row + error) % len(choices)]] ^= 1
        for error in range(in_column):
            choices = lines[error % len(lines)]
            older[choices[(codeword * in_column + error) % len(choices)], codeword] ^= 1
    keep = np.zeros((N, N), dtype=bool)
    keep[codewords] = True
    background = thin(newer, sent[block], keep, budget, block)
    if split:
        keep = np.zeros((N, N), dtype=bool)
        keep[:, codewords] = True
        background += thin(older, sent[block - 1], keep, budget, block - 1)
    return len(codewords) * t, background


def plant_row_set(received, sent, codes, first_row, first_block, half):
    """t errors in every column of every block from first_block on, in rows first_row + 32 j.

    The rows of a column take turns over the set, so every row of the set, or of its first
    half, is hit. The random errors of those blocks are left as they are.
    """
    rows = list(range(first_row, N, STORE_BANKS))
    if half:
        rows = rows[:(len(rows) + 1) // 2]
    flipped = 0
    for block in range(first_block, len(received)):
        t = gf.T_OF_CODE[codes[block]]
        bits = received[block]
        plain = sent[block].reshape(N, N)
        for column in range(N):
            chosen = [rows[(column * t + error) % len(rows)] for error in range(t)]
            for row in chosen:
                bits[row, column] = plain[row, column] ^ 1
            flipped += t
    return flipped


def clear_lines(received, sent, block, rows=(), columns=()):
    """Undo the random errors in whole rows and columns of a block."""
    bits = received[block]
    for row in rows:
        bits[row, :] = sent[block][row, :]
    for column in columns:
        bits[:, column] = sent[block][:, column]


def plant_writeback(received, sent, codes, block, groups):
    """Crossing updates from the last groups of pair block-1 into the first groups of pair block.

    The targets are the codewords of the first groups of the newer pair, and each has two
    sources in the last twice as many groups of the older pair. A source holds exactly t errors
    in its row of B(block-1): one in the column of its target and the rest in further columns of
    the target's store bank, so that updates to that bank queue up around the target's own.
    Each target holds t more errors in its row of B(block), so it is corrected only when the
    updates of its sources are taken into its read. Returns the planted cells.
    """
    t_source = gf.T_OF_CODE[codes[block - 1]]
    t_target = gf.T_OF_CODE[codes[block]]
    sources = list(range(N - 16 * groups, N))
    targets = list(range(8 * groups))
    clear_lines(received, sent, block - 1, rows=sources, columns=targets)
    clear_lines(received, sent, block - 2, columns=sources)
    clear_lines(received, sent, block, rows=targets)
    cells = []
    for index, row in enumerate(sources):
        target = targets[index % len(targets)]
        rows = [(store_row(target) + 1 + (index * 3 + extra) % 14) % (N // STORE_BANKS) for extra in range(t_source - 1)]
        columns = [target] + [store_codeword(store_bank(target), row) for row in rows]
        cells += [(block - 1, row, column) for column in columns]
    for target in targets:
        cells += [(block, target, 250 + 11 * target + 17 * error) for error in range(t_target)]
    for index, row, column in cells:
        received[index][row, column] ^= 1
    return cells


def plant_crowd(received, sent, block, first_group, bank):
    """Three consecutive groups of pair block whose corrections crowd one store bank.

    Every error lies in the column part, in a row of B(block-1) of the given store bank, so each
    crossing update goes to that bank of the older pair. The groups carry 4, 8 and 15 distinct
    entries. The rows of one store bank differ mod 16, so their flips spread over as many window
    banks. Returns the planted cells.
    """
    rows = bank_codewords(bank)
    lanes_used = [(4, 1), (8, 1), (8, 2)]
    codewords = list(range(8 * first_group, 8 * first_group + 24))
    clear_lines(received, sent, block - 1, columns=codewords)
    clear_lines(received, sent, block, rows=codewords)
    cells = []
    for step, (lanes, per_lane) in enumerate(lanes_used):
        # Lanes 7 and 0 of the last group share a row, so their entries merge
        for lane in range(lanes):
            codeword = 8 * (first_group + step) + lane
            for error in range(per_lane):
                row = rows[(lane + 8 * error) % len(rows)]
                cells.append((block - 1, row, codeword))
    for index, row, column in cells:
        received[index][row, column] ^= 1
    return cells


def plant_noisy_lane(received, lane, rate, first, last, seed):
    """Flip bits of the columns of one residue mod 32 with the given probability, as a noisy line lane does."""
    rng = np.random.default_rng(seed)
    columns = np.arange(lane, N, STORE_BANKS)
    flipped = 0
    for index in range(first, last + 1):
        hits = rng.random((N, columns.size)) < rate
        received[index][:, columns] ^= hits.astype(np.uint8)
        flipped += int(hits.sum())
    return flipped


def route_k():
    """Router writes a bank takes in one cycle, from the decode loop package."""
    match = re.search(r"PLM_ROUTE_K\s*=\s*(\d+)", DECODE_PKG.read_text())
    if match is None:
        raise ValueError(f"PLM_ROUTE_K not found in {DECODE_PKG}")
    return int(match.group(1))


class PassRecorder(WindowDecoder):
    """Window decoder that keeps the corrected positions of every pair it decodes."""

    def __init__(self, passes):
        super().__init__(passes)
        self.decoded = []

    def decode_pair(self, older, newer):
        syn = gf.syndromes(frame.codewords(older.bits, newer.bits))
        _, positions = gf.decode(syn, newer.code)
        self.decoded.append((newer.index, older.index, positions))
        return super().decode_pair(older, newer)


def group_steps(positions, older_slot, newer_slot, k):
    """Router steps of each group of a pair, and the most crossing updates the pair sends to one store bank.

    A group takes as many steps as its most crowded store or window bank needs at k entries a
    step. A store bank applies one update a cycle, so its total over the pair also bounds the pair.
    """
    steps = []
    bank_totals = [0] * STORE_BANKS
    for group in range(GROUPS):
        store = {}
        window = {}
        for lane in range(8):
            codeword = 8 * group + lane
            for place in positions[codeword]:
                place = int(place)
                if place < 0:
                    continue
                if place < N:
                    store.setdefault(store_bank(place), set()).add(("older", place))
                    halfrow = 2 * place + int(codeword >= N // 2)
                    bank = (halfrow + 16 * (older_slot % 2)) % FLIP_BANKS
                    window.setdefault(bank, set()).add(("older", halfrow, codeword % (N // 2) // 8))
                else:
                    column = place - N
                    store.setdefault(store_bank(column), set()).add(("newer", column))
                    halfrow = 2 * codeword + int(column >= N // 2)
                    bank = (halfrow + 16 * (newer_slot % 2)) % FLIP_BANKS
                    window.setdefault(bank, set()).add(("newer", halfrow, column))
        most = max([len(entries) for entries in store.values()] + [len(entries) for entries in window.values()] + [1])
        steps.append(math.ceil(most / k))
        for bank, entries in store.items():
            bank_totals[bank] += len(entries)
    return steps, max(bank_totals)


def pack(syn):
    syn = syn.astype(np.int64)
    return syn[:, 0] | syn[:, 1] << M | syn[:, 2] << 2 * M | syn[:, 3] << 3 * M


def run_model(received, codes, passes, marked, k, quiet=False):
    """Each pass's flips, the failed codewords of each departing pair and the estimated pass lengths."""
    count = len(codes)
    decoder = PassRecorder(lambda period: passes[period] if 0 <= period < count else 0)
    zero = np.zeros((N, N), dtype=np.uint8)
    decoder.push(RxBlock(-1, zero.copy(), codes[0]))
    flips = []
    failed = []
    lengths = []
    for period in range(count):
        before = {index: block.bits.copy() for index, block in decoder.blocks.items()}
        failed_before = decoder.counters.failed_cw
        decoder.decoded = []
        decoder.push(RxBlock(period, received[period].copy(), codes[period], period in marked))
        failed.append(decoder.counters.failed_cw - failed_before)
        for index, bits in before.items():
            block = decoder.blocks.get(index)
            if block is None:
                continue
            for row, column in zip(*np.nonzero(bits ^ block.bits)):
                flips.append((period, index, int(row), int(column)))

        # Estimate the pass from the router steps of its groups
        length = PASS_SLACK
        for newer, older, positions in decoder.decoded:
            steps, bank_most = group_steps(positions, older % 8, newer % 8, k)
            length += max(GROUPS, sum(steps), bank_most) + PAIR_DRAIN
        lengths.append(length if decoder.decoded else 0)
        if not quiet:
            print(f"period {period}: passes {passes[period]}, "
                  f"{sum(1 for flip in flips if flip[0] == period)} flips, estimated {lengths[-1]} cycles", flush=True)
    return flips, failed, lengths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=16)
    parser.add_argument("--code", choices=sorted(CODES), default="t4")
    parser.add_argument("--ber", type=float, default=0.0)
    parser.add_argument("--passes", default="5", help="a number, or 'random' for 0 to 5 per period")
    parser.add_argument("--no-pass", default="",
                        help="comma-separated periods without a pass, so that a pair is first decoded one period later")
    parser.add_argument("--marked", default="", help="comma-separated block indices")
    parser.add_argument("--directed", action="store_true")
    parser.add_argument("--require-no-skip", action="store_true")
    parser.add_argument("--require-skip-past-marked", action="store_true",
                        help="a pass must skip groups after passing over a marked pair")
    parser.add_argument("--dense-groups", type=int, default=0,
                        help="groups of the dense block with t errors a row in one store bank")
    parser.add_argument("--dense-last", type=int, default=0,
                        help="groups at the end of the dense block's pair planted the same way")
    parser.add_argument("--dense-block", type=int, default=20)
    parser.add_argument("--dense-bank", default="5", help="comma-separated store banks")
    parser.add_argument("--require-no-late", action="store_true",
                        help="fail on a late pass or a pass in flight at a boundary, skipped groups allowed")
    parser.add_argument("--row-set", type=int, default=-1,
                        help="k of the row set k, k + 32, ..., k + 448 that carries t errors in every column")
    parser.add_argument("--row-set-from", type=int, default=6, help="first block with the row set errors")
    parser.add_argument("--row-set-half", action="store_true", help="use only the first half of the row set")
    parser.add_argument("--dense-split", action="store_true",
                        help="move half of each dense codeword's errors into the older block")
    parser.add_argument("--invert-block", type=int, default=-1,
                        help="block in which a run of whole rows is inverted, from row 100 column 200")
    parser.add_argument("--invert-rows", type=int, default=5)
    parser.add_argument("--writeback-block", type=int, default=-1,
                        help="block whose pair reads, in its first groups, updates from the last groups before it")
    parser.add_argument("--writeback-groups", type=int, default=2)
    parser.add_argument("--crowd-block", type=int, default=-1,
                        help="block whose pair has three consecutive groups crowding one store and one window bank")
    parser.add_argument("--crowd-group", type=int, default=20)
    parser.add_argument("--crowd-bank", type=int, default=9)
    parser.add_argument("--noisy-lane", type=int, default=-1, help="column residue mod 32 of a noisy line lane")
    parser.add_argument("--noisy-rate", type=float, default=0.05)
    parser.add_argument("--noisy-blocks", default="", help="first and last block on the noisy lane")
    parser.add_argument("--passes-at-overrun", type=int, default=-1,
                        help="passes from the boundary that the first pass estimated to overrun runs into")
    parser.add_argument("--require-coverage", default="", help="comma-separated coverage points the bench must hit")
    options = parser.parse_args()

    start = time.time()
    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(options.seed)
    count = options.blocks

    # Encode and impair
    choices = CODES[options.code]
    codes = [choices[int(rng.integers(len(choices)))] for _ in range(count)]
    sent = transmit(codes, rng)
    received = []
    for index, block in enumerate(sent):
        bits = block.reshape(-1)
        if options.ber > 0:
            bits, _ = channel.random_flips(bits, options.ber, options.seed * 100003 + index)
        received.append(bits.reshape(N, N).copy())
    no_pass = plant(received, codes, rng) if options.directed else set()
    no_pass |= {int(value) for value in options.no_pass.split(",") if value}
    if 8 * (options.dense_groups + options.dense_last) > N:
        parser.error("the first and last dense groups overlap")
    if options.dense_groups or options.dense_last:
        budget = int(round(max(options.ber, 1e-9) * N * N))
        banks = [int(value) for value in options.dense_bank.split(",")]
        dense, background = plant_dense(received, [block.reshape(N, N) for block in sent], codes,
                                        options.dense_block, options.dense_groups, options.dense_last,
                                        banks, options.dense_split, budget)
        tail = f" and the last {options.dense_last}" if options.dense_last else ""
        print(f"block {options.dense_block}: {dense} errors in {options.dense_groups} dense groups{tail} "
              f"on bank {options.dense_bank}, {background} random errors, budget {budget}", flush=True)
    if options.row_set >= 0:
        flipped = plant_row_set(received, sent, codes, options.row_set, options.row_set_from,
                                options.row_set_half)
        print(f"blocks {options.row_set_from} on: {flipped} errors in rows {options.row_set} mod {STORE_BANKS}",
              flush=True)
    if options.invert_block >= 0:
        # Invert a run of row lengths, so that every column of the block holds that many errors
        first_bit = 100 * N + 200
        flat = received[options.invert_block].reshape(-1)
        flat[first_bit:first_bit + options.invert_rows * N] ^= 1
        print(f"block {options.invert_block}: {options.invert_rows * N} bits inverted", flush=True)

    # Plant the decode-loop cases, each with the period whose pass must correct it
    planned = {}
    forced_passes = {}
    plain = [block.reshape(N, N) for block in sent]
    if options.writeback_block >= 0:
        block = options.writeback_block
        cells = plant_writeback(received, plain, codes, block, options.writeback_groups)
        forced_passes[block] = 0
        planned["writeback"] = (block + 1, cells)
        print(f"block {block}: {len(cells)} errors, the last {2 * options.writeback_groups} groups of pair "
              f"{block - 1} update the first {options.writeback_groups} of pair {block} in the pass of period "
              f"{block + 1}", flush=True)
    if options.crowd_block >= 0:
        block = options.crowd_block
        cells = plant_crowd(received, plain, block, options.crowd_group, options.crowd_bank)
        forced_passes[block] = 0
        forced_passes[block + 1] = 1
        planned["crowd"] = (block + 1, cells)
        print(f"block {block}: {len(cells)} errors in groups {options.crowd_group} to {options.crowd_group + 2}, "
              f"all updates to store bank {options.crowd_bank} of pair {block - 1}", flush=True)
    if options.noisy_lane >= 0:
        first, last = (int(value) for value in options.noisy_blocks.split(","))
        flipped = plant_noisy_lane(received, options.noisy_lane, options.noisy_rate, first, last,
                                   options.seed * 7919 + options.noisy_lane)
        print(f"blocks {first} to {last}: {flipped} errors on columns {options.noisy_lane} mod {STORE_BANKS}",
              flush=True)
    errors = sum(int((r ^ s).sum()) for r, s in zip(received, sent))
    print(f"encoded {count} blocks, {errors} bit errors", flush=True)

    # Passes per period and marked blocks
    if options.passes == "random":
        passes = [int(value) for value in rng.integers(0, 6, count)]
    else:
        passes = [int(options.passes)] * count
    for period in no_pass:
        if period < count:
            passes[period] = 0
    for period, value in forced_passes.items():
        if period < count:
            passes[period] = value
    marked = {int(value) for value in options.marked.split(",") if value}

    # Run the model, then move RX_PASSES at the boundary that the first long pass runs into
    k = route_k()
    flips, failed, lengths = run_model(received, codes, passes, marked, k, quiet=options.passes_at_overrun >= 0)
    if options.passes_at_overrun >= 0:
        overrun = next((period for period, length in enumerate(lengths) if length > PERIOD - 1), None)
        if overrun is None or overrun + 1 >= count:
            print(f"no pass is estimated to overrun before the last period, longest {max(lengths)} cycles")
            print("TEST FAILED")
            return 1
        print(f"pass of period {overrun} is estimated at {lengths[overrun]} cycles, RX_PASSES {passes[overrun]} "
              f"changes to {options.passes_at_overrun} at the boundary of period {overrun + 1}", flush=True)
        passes[overrun + 1:] = [options.passes_at_overrun] * (count - overrun - 1)
        flips, failed, lengths = run_model(received, codes, passes, marked, k)

    # Check that the planted cases decode as planned
    for name, (period, cells) in planned.items():
        made = {(index, row, column) for when, index, row, column in flips if when == period}
        missing = [cell for cell in cells if cell not in made]
        print(f"{name}: {len(cells) - len(missing)} of {len(cells)} planted errors corrected in period {period}",
              flush=True)
        if missing:
            print(f"{name}: planted errors not corrected as planned, first {missing[:5]}")
            print("TEST FAILED")
            return 1
    zero = np.zeros((N, N), dtype=np.uint8)

    # Arrival syndromes of each forming pair as received
    with open(out / "stimulus.txt", "w") as handle:
        handle.write(f"{count}\n")
        previous = zero
        for period in range(count):
            values = pack(gf.syndromes(frame.codewords(previous, received[period])))
            handle.write(f"{codes[period]} {int(period in marked)} {passes[period]}\n")
            handle.write(" ".join(f"{int(value):010x}" for value in values) + "\n")
            previous = received[period]

    np.savez_compressed(
        out / "expected.npz",
        received=np.stack([zero] + received),
        codes=np.array(codes),
        passes=np.array(passes),
        marked=np.array(sorted(marked), dtype=np.int64),
        flips=np.array(flips, dtype=np.int64).reshape(-1, 4),
        failed=np.array(failed),
    )
    meta = {
        "require_no_skip": bool(options.require_no_skip),
        "require_skip_past_marked": bool(options.require_skip_past_marked),
        "require_no_late": bool(options.require_no_late),
        "coverage": (DIRECTED_COVERAGE if options.directed and options.passes == "5" else [])
        + [name for name in options.require_coverage.split(",") if name],
    }
    (out / "meta.json").write_text(json.dumps(meta) + "\n")
    print(f"wrote {out} in {time.time() - start:.1f} s", flush=True)
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
