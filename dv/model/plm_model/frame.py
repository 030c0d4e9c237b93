# Frame layout, overhead fields and staircase encoder

from dataclasses import dataclass

import numpy as np

from .gf import CODE_T3, CODE_T4

N = 480
W = 512
WORDS = N * N // W
CW_LEN = 2 * N
PARITY = {CODE_T3: 30, CODE_T4: 40}
INFO = {code: N - PARITY[code] for code in PARITY}
GENERATOR = {CODE_T3: 0x50A91113, CODE_T4: 0x182EBE91E9B}

ALIGN_WORD = 0x00004283E19A7FFF
AW_BITS = 64
FF_BITS = 64
FF_COPIES = 3
OH_BITS = AW_BITS + FF_COPIES * FF_BITS
PAYLOAD = {code: N * INFO[code] - OH_BITS for code in INFO}
SLOTS = {code: PAYLOAD[code] // W for code in PAYLOAD}

CRC_POLY = 0x3D65
CRC_INIT = 0xFFFF
CRC_DATA_BITS = 48

COUNTDOWN_MAX = 1023
SWITCH_MIN = 16
SWITCH_MAX = 1023
COUNT_MOD = 1 << 16


def crc16(fields):
    crc = CRC_INIT
    for index in range(CRC_DATA_BITS):
        feedback = ((crc >> 15) ^ (fields >> index)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


@dataclass
class FrameFields:
    frame_count: int = 0
    code: int = CODE_T3
    next_code: int = CODE_T3
    countdown: int = 0
    prev_words: int = 0
    reserved: int = 0

    def data_bits(self):
        return (
            (self.frame_count & 0xFFFF)
            | (self.code & 1) << 16
            | (self.next_code & 1) << 17
            | (self.countdown & 0x3FF) << 18
            | (self.prev_words & 0x1FF) << 28
            | (self.reserved & 0x7FF) << 37
        )

    def copy_value(self):
        data = self.data_bits()
        return data | crc16(data) << CRC_DATA_BITS


def unpack_copy(value):
    """Fields of a 64-bit copy and whether its CRC holds."""
    data = value & ((1 << CRC_DATA_BITS) - 1)
    fields = FrameFields(
        frame_count=data & 0xFFFF,
        code=(data >> 16) & 1,
        next_code=(data >> 17) & 1,
        countdown=(data >> 18) & 0x3FF,
        prev_words=(data >> 28) & 0x1FF,
        reserved=(data >> 37) & 0x7FF,
    )
    return fields, crc16(data) == value >> CRC_DATA_BITS


def int_to_bits(value, width):
    raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:width]


def bits_to_int(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes(), "little")


# Stream bit of every information bit, row by row
def _info_stream(code):
    info = INFO[code]
    rows = np.repeat(np.arange(N), info)
    cols = np.tile(np.arange(info), N)
    return rows * N + cols


INFO_STREAM = {code: _info_stream(code) for code in INFO}
SLOT_FIRST_WORD = {
    code: INFO_STREAM[code][OH_BITS + W * np.arange(SLOTS[code])] // W for code in INFO
}


def _parity_matrix(code):
    # Row p holds x^(959-p) mod g, parity column j carries x^(width-1-j)
    width = PARITY[code]
    info_len = CW_LEN - width
    matrix = np.zeros((info_len, width), dtype=np.float32)
    remainder = 1
    by_degree = []
    for degree in range(CW_LEN):
        by_degree.append(remainder)
        carry = remainder >> (width - 1) & 1
        remainder = (remainder << 1) & ((1 << width) - 1)
        if carry:
            remainder ^= GENERATOR[code] & ((1 << width) - 1)
    for position in range(info_len):
        value = by_degree[CW_LEN - 1 - position]
        for column in range(width):
            matrix[position, column] = value >> (width - 1 - column) & 1
    return matrix


PARITY_MATRIX = {code: _parity_matrix(code) for code in INFO}


def overhead_bits(fields):
    copy = int_to_bits(fields.copy_value(), FF_BITS)
    return np.concatenate([int_to_bits(ALIGN_WORD, AW_BITS), copy, copy, copy])


def info_bits(fields, slot_words):
    """Information bits of one frame. slot_words holds a client word or None for fill."""
    code = fields.code
    bits = np.zeros(N * INFO[code], dtype=np.uint8)
    bits[:OH_BITS] = overhead_bits(fields)
    for slot, word in enumerate(slot_words):
        if word is not None:
            start = OH_BITS + W * slot
            bits[start:start + W] = int_to_bits(word, W)
    return bits


def encode_rows(info, code, previous):
    """Block B(i) from its information bits and the previous block B(i-1)."""
    rows = info.reshape(N, INFO[code])
    message = np.concatenate([previous.T, rows], axis=1).astype(np.float32)
    parity = (message @ PARITY_MATRIX[code]).astype(np.int64) & 1
    return np.concatenate([rows, parity.astype(np.uint8)], axis=1)


def codewords(previous, block):
    """The 480 codewords of the pair (previous, block) as rows of 960 bits."""
    return np.concatenate([previous.T, block], axis=1)


def block_words(block):
    """The 450 line words of a block as Python ints."""
    packed = np.packbits(block.reshape(WORDS, W), axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def words_to_block(words):
    bits = np.stack([int_to_bits(word, W) for word in words])
    return bits.reshape(N, N)


def payload_words(block, code, count=None):
    """Client words read back from the slots of a block."""
    info = block[:, :INFO[code]].reshape(-1)
    slots = SLOTS[code] if count is None else count
    payload = info[OH_BITS:OH_BITS + W * slots].reshape(slots, W)
    packed = np.packbits(payload, axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def overhead_copies(block):
    """The three 64-bit copies and the alignment word found in row 0."""
    row = block[0]
    align = bits_to_int(row[:AW_BITS])
    copies = [bits_to_int(row[AW_BITS + FF_BITS * index:AW_BITS + FF_BITS * (index + 1)]) for index in range(FF_COPIES)]
    return align, copies


class Encoder:
    """Staircase encoder over a sequence of blocks, starting from B(-1) = 0."""

    def __init__(self):
        self.previous = np.zeros((N, N), dtype=np.uint8)

    def reset(self):
        self.previous[:] = 0

    def encode(self, fields, slot_words):
        block = encode_rows(info_bits(fields, slot_words), fields.code, self.previous)
        self.previous = block
        return block
