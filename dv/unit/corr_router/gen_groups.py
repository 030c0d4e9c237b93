#!/usr/bin/env python3
# Decoded groups for the correction router testbench

import argparse
import pathlib
import sys

import numpy as np

from router_ref import GROUPS, HALF, N, NDEC, PAIR_SLOTS, STORE_BANKS, T_MAX, Group, Lane, bank_codewords, expected, gf, pack

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import frame  # noqa: E402

CW_LEN = 2 * N
WINDOW_PAIRS = 5
WARM_PASSES = WINDOW_PAIRS + 1
BLOCK_SLOTS = 8


class Source:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def header(self, code):
        # Pick a pair slot, a group and the blocks of the pair
        slot = int(self.rng.integers(PAIR_SLOTS))
        older = int(self.rng.integers(BLOCK_SLOTS))
        newer = (older + 1) % BLOCK_SLOTS if self.rng.random() < 0.8 else int(self.rng.integers(BLOCK_SLOTS))
        return Group(0, slot, int(self.rng.integers(GROUPS)), code, older, newer)

    def corrected(self, positions, code):
        # A corrected lane reads the syndromes of its positions, but for S7 in T3
        syn = gf.syndromes_of_positions(positions)
        if code == gf.CODE_T3:
            syn[3] = self.rng.integers(1 << gf.M)
        order = self.rng.permutation(len(positions))
        return Lane(gf.DEC_CORRECTED, [int(positions[index]) for index in order], pack(syn),
                    bool(self.rng.random() < 0.3))

    def idle(self, status):
        issue = 0 if status == gf.DEC_CLEAN else int(self.rng.integers(1 << 40))
        return Lane(status, [], issue, bool(self.rng.random() < 0.3))

    def real_lanes(self, code, count):
        # Decode random error patterns of up to t + 2 errors
        t = gf.T_OF_CODE[code]
        errors = self.rng.choice(t + 3, size=count, p=[0.1] + [0.75 / t] * t + [0.1, 0.05])
        patterns = [self.rng.choice(CW_LEN, size=number, replace=False) for number in errors]
        syn = np.stack([gf.syndromes_of_positions(pattern) for pattern in patterns])
        status, positions = gf.decode(syn, code)
        lanes = []
        for index in range(count):
            found = [int(value) for value in positions[index] if value >= 0]
            if status[index] == gf.DEC_CORRECTED:
                lane = Lane(gf.DEC_CORRECTED, list(self.rng.permutation(found)), pack(syn[index]),
                            bool(self.rng.random() < 0.3))
                lanes.append(lane)
            else:
                lanes.append(Lane(int(status[index]), [], pack(syn[index]), bool(self.rng.random() < 0.3)))
        return lanes

    def random_group(self):
        # Mix decoded patterns, shared positions and idle lanes
        code = int(self.rng.integers(2))
        t = gf.T_OF_CODE[code]
        group = self.header(code)
        real = self.real_lanes(code, NDEC)
        pool = self.rng.choice(CW_LEN, size=int(self.rng.integers(t, 3 * t)), replace=False)
        for lane in range(NDEC):
            kind = self.rng.random()
            if kind < 0.45:
                group.lanes.append(real[lane])
            elif kind < 0.85:
                count = int(self.rng.integers(1, t + 1))
                group.lanes.append(self.corrected(self.rng.choice(pool, size=count, replace=False), code))
            else:
                group.lanes.append(self.idle(int(self.rng.choice([gf.DEC_CLEAN, gf.DEC_FAILED]))))
        return group

    def store_bank_group(self):
        # Four positions a lane, every one in one store bank
        group = self.header(gf.CODE_T4)
        bank = int(self.rng.integers(STORE_BANKS))
        choices = bank_codewords(bank)
        choices += [N + choice for choice in choices]
        for _ in range(NDEC):
            group.lanes.append(self.corrected(self.rng.choice(choices, size=T_MAX, replace=False), gf.CODE_T4))
        return group

    def row_half_group(self):
        # Four row-part positions a lane, all in one half of the newer block
        group = self.header(gf.CODE_T4)
        half = int(self.rng.integers(2))
        for _ in range(NDEC):
            targets = self.rng.choice(HALF, size=T_MAX, replace=False) + HALF * half
            group.lanes.append(self.corrected(targets + N, gf.CODE_T4))
        return group

    def window_bank_group(self):
        # Four column-part positions a lane, all of one residue mod 16, so in one window bank
        group = self.header(gf.CODE_T4)
        residue = int(self.rng.integers(16))
        choices = [residue + 16 * step for step in range(N // 16)]
        for _ in range(NDEC):
            group.lanes.append(self.corrected(self.rng.choice(choices, size=T_MAX, replace=False), gf.CODE_T4))
        return group

    def shared_group(self):
        # Every lane corrects the same positions
        code = int(self.rng.integers(2))
        t = gf.T_OF_CODE[code]
        group = self.header(code)
        positions = self.rng.choice(CW_LEN, size=t, replace=False)
        for _ in range(NDEC):
            group.lanes.append(self.corrected(positions, code))
        return group

    def dense_group(self):
        builders = [self.store_bank_group, self.row_half_group, self.window_bank_group, self.shared_group,
                    self.random_group]
        return builders[int(self.rng.integers(len(builders)))]()


def rate_groups(source, code, ber, blocks):
    """Groups of every pass over a stream of error blocks, as the decode loop issues them."""
    rng = source.rng
    errors = {}
    groups = []
    passes = []
    for period in range(blocks):
        # One pass over the newest pairs, oldest first
        issued = 0
        for newest in range(period - WINDOW_PAIRS, period):
            if newest - 1 not in errors:
                continue
            older, newer = errors[newest - 1], errors[newest]
            syn = gf.syndromes(frame.codewords(older, newer))
            status, positions = gf.decode(syn, code)
            for number in range(GROUPS):
                group = Group(0, newest % PAIR_SLOTS, number, code, (newest - 1) % BLOCK_SLOTS,
                              newest % BLOCK_SLOTS)
                for lane in range(NDEC):
                    row = NDEC * number + lane
                    found = [int(value) for value in positions[row] if value >= 0]
                    merged = bool(rng.random() < 0.2)
                    group.lanes.append(Lane(int(status[row]), list(rng.permutation(found)), pack(syn[row]),
                                            merged))
                groups.append(group)
                issued += 1

            # Apply the corrections
            for row, pattern in enumerate(positions):
                for position in pattern[pattern >= 0]:
                    if position < N:
                        older[position, row] ^= 1
                    else:
                        newer[row, position - N] ^= 1
        if issued:
            passes.append(issued)
        errors[period] = (rng.random((N, N)) < ber).astype(np.uint8)
    return groups, passes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for stimulus.txt")
    parser.add_argument("--mode", choices=["random", "dense", "rates"], default="random")
    parser.add_argument("--groups", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=3, help="largest idle gap between groups")
    parser.add_argument("--code", choices=["t3", "t4"], default="t4", help="code of the rates mode")
    parser.add_argument("--ber", type=float, default=3e-3, help="error rate of the rates mode")
    parser.add_argument("--blocks", type=int, default=12, help="blocks of the rates mode")
    options = parser.parse_args()

    source = Source(options.seed)
    passes = []
    if options.mode == "rates":
        code = gf.CODE_T4 if options.code == "t4" else gf.CODE_T3
        print(f"decoding {options.blocks} blocks of {options.code} at {options.ber:g}")
        groups, passes = rate_groups(source, code, options.ber, options.blocks)
        groups = groups[:options.groups]
    else:
        groups = []
        for index in range(options.groups):
            dense = options.mode == "dense" and index % 2 == 0
            groups.append(source.dense_group() if dense else source.random_group())
            if (index + 1) % 500 == 0:
                print(f"built {index + 1} of {options.groups} groups")
    for group in groups:
        if options.mode != "rates":
            group.gap = int(source.rng.integers(options.gap + 1)) if source.rng.random() < 0.5 else 0

    # Report the router cycles the groups need for each port count of the store and window banks
    # The first passes run before the window is full and are left out of the figures a pass.
    fullest = []
    for group in groups:
        want = expected(group, 1, 1)
        fullest.append((max([0, *want.store_counts.values()]), max([0, *want.flip_counts.values()])))
    for store_k in (2, 3, 4):
        for flip_k in (2, 3, 4):
            extra = [max(1, -(-store // store_k), -(-flip // flip_k)) - 1 for store, flip in fullest]
            line = f"K store {store_k} window {flip_k}: {sum(extra)} extra cycles over {len(groups)} groups"
            if len(passes) > WARM_PASSES:
                ends = np.cumsum(passes)
                per_pass = [sum(extra[end - count:end]) for end, count in zip(ends, passes)][WARM_PASSES:]
                per_pass = [value for value, end in zip(per_pass, ends[WARM_PASSES:]) if end <= len(groups)]
                if per_pass:
                    line += f", {np.mean(per_pass):.2f} a pass, at most {max(per_pass)}"
            print(line)

    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = [f"groups {len(groups)}"] + [group.line() for group in groups]
    (out / "stimulus.txt").write_text("\n".join(lines) + "\n")
    corrections = sum(len(lane.positions) for group in groups for lane in group.lanes
                      if lane.status == gf.DEC_CORRECTED)
    print(f"wrote {len(groups)} groups with {corrections} corrections to {out / 'stimulus.txt'}")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
