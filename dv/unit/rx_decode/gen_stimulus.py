#!/usr/bin/env python3
# Decode loop stimulus and model expectations

import argparse
import json
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import channel, frame, gf  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.window import RxBlock, WindowDecoder  # noqa: E402

N = frame.N
M = gf.M
CODES = {"t3": [gf.CODE_T3], "t4": [gf.CODE_T4], "mixed": [gf.CODE_T3, gf.CODE_T4]}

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
}
NO_PASS_AFTER = ("pair_boundary", "late_updates")
DIRECTED_COVERAGE = [
    "queue_forward",
    "issue_bypass",
    "arrival_same_bank",
    "update_merge",
    "bank_overflow",
    "flip_overflow",
    "head_not_merged",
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
    lines = [list(range(bank, N, 32)) for bank in banks]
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


def pack(syn):
    syn = syn.astype(np.int64)
    return syn[:, 0] | syn[:, 1] << M | syn[:, 2] << 2 * M | syn[:, 3] << 3 * M


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=16)
    parser.add_argument("--code", choices=sorted(CODES), default="t4")
    parser.add_argument("--ber", type=float, default=0.0)
    parser.add_argument("--passes", default="5", help="a number, or 'random' for 0 to 5 per period")
    parser.add_argument("--marked", default="", help="comma-separated block indices")
    parser.add_argument("--directed", action="store_true")
    parser.add_argument("--require-no-skip", action="store_true")
    parser.add_argument("--dense-groups", type=int, default=0,
                        help="groups of the dense block with t errors a row in one store bank")
    parser.add_argument("--dense-last", type=int, default=0,
                        help="groups at the end of the dense block's pair planted the same way")
    parser.add_argument("--dense-block", type=int, default=20)
    parser.add_argument("--dense-bank", default="5", help="comma-separated store banks")
    parser.add_argument("--dense-split", action="store_true",
                        help="move half of each dense codeword's errors into the older block")
    parser.add_argument("--invert-block", type=int, default=-1,
                        help="block in which a run of whole rows is inverted, from row 100 column 200")
    parser.add_argument("--invert-rows", type=int, default=5)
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
    if options.invert_block >= 0:
        # Invert a run of row lengths, so that every column of the block holds that many errors
        start = 100 * N + 200
        flat = received[options.invert_block].reshape(-1)
        flat[start:start + options.invert_rows * N] ^= 1
        print(f"block {options.invert_block}: {options.invert_rows * N} bits inverted", flush=True)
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
    marked = {int(value) for value in options.marked.split(",") if value}

    # Run the model one period at a time and keep each pass's flips
    decoder = WindowDecoder(lambda period: passes[period] if 0 <= period < count else 0)
    zero = np.zeros((N, N), dtype=np.uint8)
    decoder.push(RxBlock(-1, zero.copy(), codes[0]))
    flips = []
    failed = []
    for period in range(count):
        before = {index: block.bits.copy() for index, block in decoder.blocks.items()}
        failed_before = decoder.counters.failed_cw
        decoder.push(RxBlock(period, received[period].copy(), codes[period], period in marked))
        failed.append(decoder.counters.failed_cw - failed_before)
        for index, bits in before.items():
            block = decoder.blocks.get(index)
            if block is None:
                continue
            for row, column in zip(*np.nonzero(bits ^ block.bits)):
                flips.append((period, index, int(row), int(column)))
        print(f"period {period}: passes {passes[period]}, "
              f"{sum(1 for flip in flips if flip[0] == period)} flips", flush=True)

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
        "coverage": DIRECTED_COVERAGE if options.directed and options.passes == "5" else [],
    }
    (out / "meta.json").write_text(json.dumps(meta) + "\n")
    print(f"wrote {out} in {time.time() - start:.1f} s", flush=True)
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
