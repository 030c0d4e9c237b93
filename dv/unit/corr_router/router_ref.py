# Correction router reference

import pathlib
import sys
from collections import Counter
from dataclasses import dataclass, field

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from plm_model import gf  # noqa: E402

N = 480
HALF = N // 2
NDEC = 8
T_MAX = 4
PAIR_SLOTS = 8
STORE_BANKS = 32
FLIP_BANKS = 32
GROUPS = N // NDEC
M = gf.M


def pack(syn):
    return int(syn[0]) | int(syn[1]) << M | int(syn[2]) << 2 * M | int(syn[3]) << 3 * M


def unpack(value):
    return [value >> (M * index) & ((1 << M) - 1) for index in range(4)]


@dataclass
class Lane:
    status: int
    positions: list
    issue: int
    merged: bool


@dataclass
class Group:
    gap: int
    slot: int
    group: int
    code: int
    older: int
    newer: int
    lanes: list = field(default_factory=list)

    def line(self):
        merged = sum(int(lane.merged) << index for index, lane in enumerate(self.lanes))
        fields = [f"G {self.gap} {self.slot} {self.group} {self.code} {self.older} {self.newer} {merged:02x}"]
        for lane in self.lanes:
            positions = list(lane.positions) + [0] * (T_MAX - len(lane.positions))
            valid = (1 << len(lane.positions)) - 1
            fields.append(f"{lane.status} {len(lane.positions)} {valid} "
                          + " ".join(str(position) for position in positions) + f" {lane.issue:010x}")
        return " ".join(fields)


def parse_group(line):
    fields = line.split()
    if fields[0] != "G" or len(fields) != 8 + NDEC * 8:
        raise ValueError(f"not a group line: {line}")
    gap, slot, group, code, older, newer = (int(value) for value in fields[1:7])
    merged = int(fields[7], 16)
    lanes = []
    for lane in range(NDEC):
        part = fields[8 + lane * 8:16 + lane * 8]
        status, count, valid = int(part[0]), int(part[1]), int(part[2])
        if valid != (1 << count) - 1:
            raise ValueError(f"position mask {valid} does not match count {count}")
        positions = [int(value) for value in part[3:3 + count]]
        lanes.append(Lane(status, positions, int(part[7], 16), bool(merged >> lane & 1)))
    return Group(gap, slot, group, code, older, newer, lanes)


def read_stimulus(path):
    groups = []
    lines = pathlib.Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("groups "):
        raise ValueError(f"{path} has no groups header")
    for line in lines[1:]:
        if line.strip():
            groups.append(parse_group(line))
    if len(groups) != int(lines[0].split()[1]):
        raise ValueError(f"{path} announces {lines[0].split()[1]} groups and holds {len(groups)}")
    return groups


def store_bank(codeword):
    """Store bank of a codeword: its low five bits XOR its row of 32."""
    return (codeword % STORE_BANKS) ^ (codeword // STORE_BANKS)


def store_row(codeword):
    return codeword // STORE_BANKS


def store_codeword(bank, row):
    """Codeword held in a row of a store bank."""
    return STORE_BANKS * row + (bank ^ row)


def bank_codewords(bank):
    """The codewords one store bank holds, in row order."""
    return [store_codeword(bank, row) for row in range(N // STORE_BANKS)]


def flip_bank(block, halfrow):
    return (halfrow + 16 * (block % 2)) % FLIP_BANKS


@dataclass
class Expected:
    updates: Counter
    flips: Counter
    writeback: tuple
    steps: int
    store_counts: Counter
    flip_counts: Counter


def expected(group, store_k, flip_k):
    """Store updates, flips, write-back and router cycles of one decoded group.

    Updates are (bank, pair slot, row, value) with the values of one store entry summed. Flips are
    (bank, block, half-row, byte, mask), column-part flips of one position merged into one mask.
    """
    updates = {}
    column_flips = {}
    row_flips = []
    lane_valid = 0
    plain = 0
    values = [0] * NDEC
    for lane_index, lane in enumerate(group.lanes):
        plain |= int(not lane.merged) << lane_index
        if lane.status != gf.DEC_CORRECTED:
            continue
        codeword = NDEC * group.group + lane_index
        for position in lane.positions:
            if position < N:
                # Bit B(j-1)[p][r] is position 480 + r of codeword p of pair j-1
                key = (store_bank(position), (group.slot - 1) % PAIR_SLOTS, store_row(position))
                delta = pack(gf.POS_SYN[N + codeword])
                flip_key = (group.older, 2 * position + (codeword >= HALF), (codeword % HALF) // 8)
                column_flips[flip_key] = column_flips.get(flip_key, 0) | 1 << (codeword % 8)
            else:
                # Bit B(j)[r][q] is position r of codeword q of pair j+1
                target = position - N
                key = (store_bank(target), (group.slot + 1) % PAIR_SLOTS, store_row(target))
                delta = pack(gf.POS_SYN[codeword])
                row_flips.append((group.newer, 2 * codeword + (target >= HALF), (target % HALF) // 8,
                                  1 << (target % 8)))
            updates[key] = updates.get(key, 0) ^ delta

        # Write back the syndromes of the corrected positions
        corrected = pack(gf.syndromes_of_positions(lane.positions))
        lane_valid |= 1 << lane_index
        values[lane_index] = corrected if lane.merged else lane.issue ^ corrected

    update_set = Counter((bank, slot, row, value) for (bank, slot, row), value in updates.items())
    flips = [(*key, mask) for key, mask in column_flips.items()] + row_flips
    flip_set = Counter((flip_bank(block, halfrow), block, halfrow, byte, mask)
                       for block, halfrow, byte, mask in flips)
    store_counts = Counter(bank for bank, _, _, _ in update_set.elements())
    flip_counts = Counter(bank for bank, _, _, _, _ in flip_set.elements())
    steps = max(1, -(-max([0, *store_counts.values()]) // store_k),
                -(-max([0, *flip_counts.values()]) // flip_k))
    writeback = None
    if lane_valid:
        writeback = (group.slot, group.group, lane_valid, plain & lane_valid,
                     tuple(values[lane] if lane_valid >> lane & 1 else 0 for lane in range(NDEC)))
    return Expected(update_set, flip_set, writeback, steps, store_counts, flip_counts)
