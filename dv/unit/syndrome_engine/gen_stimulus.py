#!/usr/bin/env python3
# Syndrome engine stimulus

import argparse
import json
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import frame  # noqa: E402
from plm_model.gf import CODE_T3, CODE_T4  # noqa: E402

N = frame.N
W = frame.W
WORDS = frame.WORDS
RESET_CYCLES = 4
DRAIN_CYCLES = 12
LONG_GAP = 40


class Stream:
    """Cycle-by-cycle receive words with valid gaps and resets."""

    def __init__(self, rng, gap_rate):
        self.rng = rng
        self.gap_rate = gap_rate
        self.lines = []
        self.blocks = []

    def idle(self, cycles, rst_n=1):
        # Fill unused cycles with garbage that the engine must ignore
        for _ in range(cycles):
            index = self.rng.randrange(WORDS)
            data = self.rng.getrandbits(W)
            self.lines.append(f"{rst_n} 0 {index} {data:0128x}")

    def reset(self, drain):
        # An abrupt reset also drops the rows still in the pipeline
        if drain:
            self.idle(DRAIN_CYCLES)
        self.idle(RESET_CYCLES, rst_n=0)
        self.idle(2)

    def send(self, words, long_gap_at=None):
        for index, word in enumerate(words):
            if index == long_gap_at:
                self.idle(LONG_GAP)
            while self.rng.random() < self.gap_rate:
                self.idle(1)
            self.lines.append(f"1 1 {index} {word:0128x}")


def completed_rows(words_sent):
    # Row r is complete once the word holding stream bit 480r + 479 has been sent
    return min(N, (W * words_sent) // N)


def as_received(block, words_sent):
    seen = block.copy()
    seen[completed_rows(words_sent):] = 0
    return seen


def random_block(rng):
    return rng.integers(0, 2, size=(N, N), dtype=np.uint8)


def encoded_block(rng, code, previous):
    # Encode random information bits against the previous block as the engine will see it
    info = rng.integers(0, 2, size=N * frame.INFO[code], dtype=np.uint8)
    return frame.encode_rows(info, code, previous)


def build(options):
    rng = random.Random(options.seed)
    bits_rng = np.random.default_rng(options.seed)
    stream = Stream(rng, options.gap_rate)
    previous = np.zeros((N, N), dtype=np.uint8)

    # Scenario: kind, code, words sent, long gap before a word, reset before the block
    plan = [
        ("encoded", CODE_T4, WORDS, None, None),
        ("encoded", CODE_T3, WORDS, 100, None),
        ("random", None, WORDS, None, None),
        ("encoded", CODE_T4, 200, None, None),
        ("encoded", CODE_T3, WORDS, None, None),
        ("random", None, 15, None, None),
        ("random", None, 1, None, None),
        ("encoded", CODE_T4, WORDS, None, None),
        ("random", None, 300, None, None),
        ("encoded", CODE_T3, WORDS, None, "drained"),
        ("random", None, 14, None, None),
        ("encoded", CODE_T3, 449, None, None),
        ("encoded", CODE_T4, WORDS, 449, None),
        ("random", None, 226, None, None),
        ("encoded", CODE_T4, WORDS, None, "abrupt"),
        ("random", None, WORDS, None, None),
    ]
    for _ in range(options.extra):
        kind = rng.choice(["random", "encoded"])
        code = rng.choice([CODE_T3, CODE_T4]) if kind == "encoded" else None
        words_sent = WORDS if rng.random() < 0.7 else rng.randrange(1, WORDS)
        plan.append((kind, code, words_sent, None, None))

    stream.idle(RESET_CYCLES, rst_n=0)
    stream.idle(3)
    for number, (kind, code, words_sent, long_gap_at, reset_before) in enumerate(plan):
        if reset_before is not None:
            stream.reset(drain=reset_before == "drained")
            stream.blocks[-1]["cut_by_reset"] = reset_before == "abrupt"
            previous = np.zeros((N, N), dtype=np.uint8)
        if kind == "encoded":
            block = encoded_block(bits_rng, code, previous)
        else:
            block = random_block(bits_rng)
        words = frame.block_words(block)[:words_sent]
        stream.send(words, long_gap_at)
        stream.blocks.append({
            "block": number,
            "kind": kind,
            "code": code,
            "words": words_sent,
            "rows": completed_rows(words_sent),
            "cut_by_reset": False,
        })
        previous = as_received(block, words_sent)
        print(f"block {number}: {kind} code {code} words {words_sent}", flush=True)
    stream.idle(DRAIN_CYCLES)
    return stream


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for stimulus.txt and blocks.json")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap-rate", type=float, default=0.2)
    parser.add_argument("--extra", type=int, default=0, help="random blocks after the fixed scenario")
    options = parser.parse_args()

    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    try:
        stream = build(options)
    except Exception as error:
        print(f"stimulus generation failed: {error}")
        print("TEST FAILED")
        return 1

    (out / "stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    (out / "blocks.json").write_text(json.dumps(stream.blocks, indent=1) + "\n")
    print(f"wrote {len(stream.lines)} cycles and {len(stream.blocks)} blocks to {out}")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
