#!/usr/bin/env python3
# Residual block error rate of the window decoder

import argparse
import multiprocessing
import os
import pathlib
import sys
import time

# Hold NumPy to one thread a process before it loads, because its matrix products would
# otherwise take every core for each of the worker processes
for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ[name] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import frame, gf, rxgen  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402
from plm_model.window import DELIVERY_LAG, RxBlock, WindowDecoder  # noqa: E402

CODES = {"t3": gf.CODE_T3, "t4": gf.CODE_T4}
MAX_PROCESSES = 3
PROGRESS_BLOCKS = 500

# The first blocks are sent clean, as in the long runs of the RTL, so that the window fills
# before the errors start. Blocks past the count only push the last counted ones out.
STARTUP_BLOCKS = 8


def run_seed(job):
    code_name, ber, passes, blocks, seed = job
    code = CODES[code_name]
    rng = np.random.default_rng(seed)
    start = time.time()

    encoder = frame.Encoder()
    decoder = WindowDecoder(passes)
    decoder.push(RxBlock(-1, np.zeros((frame.N, frame.N), dtype=np.uint8), code))
    sent = {}
    previous_words = 0
    figures = {"blocks": 0, "bit_errors": 0, "failed": [], "flagged": [], "silent": [], "wrong": [],
               "uncorrected": [], "reasons": {}, "seconds": 0.0}
    total = STARTUP_BLOCKS + blocks + DELIVERY_LAG

    for index in range(total):
        # Encode a frame carrying half to all of its slots
        slots = frame.SLOTS[code]
        used = int(rng.integers(slots // 2, slots + 1))
        words = rxgen.random_words(rng, used)
        fields = FrameFields(frame_count=index & rxgen.COUNT_MASK, code=code, next_code=code,
                             prev_words=previous_words)
        block = encoder.encode(fields, words + [None] * (slots - used))
        previous_words = used
        sent[index] = (words, block)

        # Flip channel bits of the counted blocks and of the tail
        received = block.copy()
        if index >= STARTUP_BLOCKS:
            flips = np.nonzero(rng.random(received.size) < ber)[0]
            received.reshape(-1)[flips] ^= 1
            if index < STARTUP_BLOCKS + blocks:
                figures["bit_errors"] += flips.size

        # Compare every counted delivery with what was sent
        stored = decoder.blocks
        for delivery in decoder.push(RxBlock(index, received, code)):
            words_sent, block_sent = sent.pop(delivery.index, (None, None))
            if not STARTUP_BLOCKS <= delivery.index < STARTUP_BLOCKS + blocks:
                continue
            figures["blocks"] += 1
            wrong = delivery.count != len(words_sent) or delivery.words != words_sent
            if not np.array_equal(stored[delivery.index].bits, block_sent):
                figures["uncorrected"].append(delivery.index)
            if wrong:
                figures["wrong"].append(delivery.index)
            if delivery.bad:
                figures["flagged"].append(delivery.index)
                for reason in delivery.reasons:
                    figures["reasons"][reason] = figures["reasons"].get(reason, 0) + 1
            elif wrong:
                figures["silent"].append(delivery.index)
            if wrong or delivery.bad:
                figures["failed"].append(delivery.index)

        if (index + 1) % PROGRESS_BLOCKS == 0:
            print(f"seed {seed}: block {index + 1} of {total}, {len(figures['failed'])} failed, "
                  f"{len(figures['flagged'])} flagged, {time.time() - start:.0f} s", flush=True)

    figures["seconds"] = time.time() - start
    print(f"seed {seed}: done, {figures['blocks']} blocks, {len(figures['failed'])} failed "
          f"{figures['failed'][:10]}, {figures['seconds']:.0f} s", flush=True)
    return seed, figures


def clean_run_odds(rate, run):
    return (1.0 - rate) ** run


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--code", choices=sorted(CODES), required=True)
    parser.add_argument("--ber", type=float, required=True)
    parser.add_argument("--blocks", type=int, required=True, help="counted blocks a seed")
    parser.add_argument("--passes", type=int, default=5)
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    parser.add_argument("--processes", type=int, default=MAX_PROCESSES)
    parser.add_argument("--run", type=int, default=400, help="consecutive blocks the target asks to be clean")
    options = parser.parse_args()

    processes = max(1, min(options.processes, MAX_PROCESSES, len(options.seeds)))
    print(f"{options.code.upper()} at {options.ber:.1e}, {options.passes} passes, {options.blocks} blocks "
          f"on each of seeds {options.seeds}, {processes} processes", flush=True)
    start = time.time()
    jobs = [(options.code, options.ber, options.passes, options.blocks, seed) for seed in options.seeds]
    with multiprocessing.Pool(processes) as pool:
        results = pool.map(run_seed, jobs, chunksize=1)

    # Sum the seeds
    blocks = sum(figures["blocks"] for _, figures in results)
    bit_errors = sum(figures["bit_errors"] for _, figures in results)
    failed = sum(len(figures["failed"]) for _, figures in results)
    flagged = sum(len(figures["flagged"]) for _, figures in results)
    silent = sum(len(figures["silent"]) for _, figures in results)
    wrong = sum(len(figures["wrong"]) for _, figures in results)
    reasons = {}
    for _, figures in results:
        for reason, count in figures["reasons"].items():
            reasons[reason] = reasons.get(reason, 0) + count
    uncorrected = sum(len(figures["uncorrected"]) for _, figures in results)
    seconds = sum(figures["seconds"] for _, figures in results)
    for seed, figures in results:
        print(f"seed {seed}: {figures['blocks']} blocks, failed {figures['failed']}, "
              f"flagged {figures['flagged']}, wrong payload {figures['wrong']}, "
              f"unflagged with wrong payload {figures['silent']}, "
              f"block bits left wrong {figures['uncorrected']}")
    print(f"{blocks} blocks, {bit_errors} channel bit errors (rate {bit_errors / max(blocks, 1) / frame.N ** 2:.2e})")
    print(f"{failed} failed blocks: {flagged} flagged, {silent} unflagged with a wrong payload bit, "
          f"{uncorrected} with any block bit left wrong")
    print(f"{wrong} blocks with a wrong payload word or count, flagged or not")
    print(f"flag reasons: {reasons}")

    # Report the rate and the odds of a clean run, with the 95 % upper bound when none failed
    if blocks:
        rate = failed / blocks
        print(f"residual block error rate {rate:.2e}, {options.run} consecutive blocks clean with "
              f"probability {clean_run_odds(rate, options.run):.3f}")
        if failed == 0:
            bound = 1.0 - 0.05 ** (1.0 / blocks)
            print(f"95 % upper bound on the rate {bound:.2e}, {options.run} blocks clean with probability at "
                  f"least {clean_run_odds(bound, options.run):.3f}")
    print(f"{seconds / max(blocks, 1) * 1000:.0f} ms a block in one process, {time.time() - start:.0f} s in all",
          flush=True)

    if blocks != options.blocks * len(options.seeds):
        print(f"{blocks} blocks counted, {options.blocks * len(options.seeds)} asked for")
        print("TEST FAILED")
        return 1
    print("TEST PASSED" if failed == 0 else "TEST FAILED")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
