#!/usr/bin/env python3
# Overhead reads changed by a later pass

import argparse
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import channel, frame, gf, rxgen  # noqa: E402
from plm_model.window import DELIVERY_LAG, WINDOW_BLOCKS, RxBlock, WindowDecoder  # noqa: E402

CODES = {"t3": gf.CODE_T3, "t4": gf.CODE_T4}
PROGRESS_BLOCKS = 60


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--code", choices=sorted(CODES), required=True)
    parser.add_argument("--ber", type=float, required=True)
    parser.add_argument("--blocks", type=int, default=420, help="blocks delivered")
    parser.add_argument("--passes", type=int, default=5)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    start = time.time()
    code = CODES[options.code]
    rng = np.random.default_rng(options.seed)
    total = options.blocks + DELIVERY_LAG
    print(f"{options.code.upper()} at {options.ber:.1e}, {options.passes} passes, {options.blocks} blocks, "
          f"seed {options.seed}", flush=True)

    # Encode frames carrying half to all of their slots
    blocks, _ = rxgen.encode_frames(rxgen.switch_fields(0, total, code), rng)
    print(f"encoded {total} blocks in {time.time() - start:.1f} s", flush=True)

    # Impair and decode one block period at a time
    decoder = WindowDecoder(options.passes)
    decoder.push(RxBlock(-1, np.zeros((frame.N, frame.N), dtype=np.uint8), code))
    flipped = 0
    changed_at = []
    for index, block in enumerate(blocks):
        bits, positions = channel.random_flips(block.reshape(-1), options.ber, options.seed * 100003 + index)
        flipped += positions.size
        before = decoder.counters.overhead_changed
        decoder.push(RxBlock(index, bits.reshape(frame.N, frame.N).copy(), code))
        if decoder.counters.overhead_changed != before:
            changed_at.append(index - WINDOW_BLOCKS)
        if (index + 1) % PROGRESS_BLOCKS == 0:
            counters = decoder.counters
            print(f"block {index + 1}: {counters.overhead_reads} reads, {counters.overhead_changed} changed, "
                  f"{time.time() - start:.0f} s", flush=True)

    counters = decoder.counters
    print(f"{flipped} bit errors, {counters.corr_ones + counters.corr_zeros} corrections, "
          f"{counters.failed_cw} failed codewords, {counters.bad_blocks} bad blocks", flush=True)
    if changed_at:
        print(f"blocks whose overhead vote changed after it was read: {changed_at[:20]}", flush=True)
    print(f"overhead reads: {counters.overhead_reads} compared, {counters.overhead_changed} votes changed by "
          f"the next pass, {counters.count_changed} delivered counts changed", flush=True)
    print(f"done in {time.time() - start:.1f} s", flush=True)
    if counters.overhead_reads == 0:
        print("no overhead read was compared")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
