#!/usr/bin/env python3
# Frame layout and staircase encoder self-test

import pathlib
import re
import sys
import time
import traceback

import galois
import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import frame, gf, tx  # noqa: E402
from plm_model.frame import FrameFields  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
GF1024 = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
GF2 = galois.GF(2)
CRC_POLY = galois.Poly.Int(0x13D65, field=GF2)

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def crc_by_division(data):
    # Message bit 0 is the highest power, and the preset enters as 0xFFFF times x^48
    message = galois.Poly([data >> index & 1 for index in range(48)], field=GF2)
    preset = galois.Poly.Int(0xFFFF, field=GF2) * galois.Poly.Degrees([48], field=GF2)
    remainder = (message * galois.Poly.Degrees([16], field=GF2) + preset) % CRC_POLY
    return int(remainder)


def package_constants():
    text = (ROOT / "rtl" / "pkg" / "plm_pkg.sv").read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+[^=;]*?\b(PLM_\w+)\s*=\s*([^;]+);", text):
        literal = re.match(r"^\s*(?:\d+)?'h([0-9A-Fa-f_]+)\s*$", value)
        if literal:
            values[name] = int(literal.group(1).replace("_", ""), 16)
        elif re.match(r"^\s*\d+\s*$", value):
            values[name] = int(value)
    return values


def check_constants():
    print("constants: against rtl/pkg/plm_pkg.sv and the specification", flush=True)
    package = package_constants()
    wanted = {
        "PLM_N": frame.N,
        "PLM_W": frame.W,
        "PLM_PAR_T3": frame.PARITY[gf.CODE_T3],
        "PLM_PAR_T4": frame.PARITY[gf.CODE_T4],
        "PLM_GF_POLY": gf.FIELD_POLY,
        "PLM_GEN_T3": frame.GENERATOR[gf.CODE_T3],
        "PLM_GEN_T4": frame.GENERATOR[gf.CODE_T4],
        "PLM_ALIGN_WORD": frame.ALIGN_WORD,
        "PLM_CRC_POLY": frame.CRC_POLY,
        "PLM_CRC_INIT": frame.CRC_INIT,
        "PLM_TX_COMMIT_LEAD": tx.COMMIT_LEAD,
        "PLM_TX_SLOT_LEAD": tx.SLOT_LEAD,
        "PLM_TX_FIFO_DEPTH": tx.FIFO_DEPTH,
        "PLM_SWITCH_MIN": frame.SWITCH_MIN,
        "PLM_SWITCH_MAX": frame.SWITCH_MAX,
    }
    for name, value in wanted.items():
        expect(package.get(name) == value, f"{name} is {package.get(name)} in the package, model uses {value}")
    expect(frame.PAYLOAD == {0: 215744, 1: 210944}, f"payload sizes {frame.PAYLOAD}")
    expect(frame.SLOTS == {0: 421, 1: 412}, f"slot counts {frame.SLOTS}")
    expect(frame.PAYLOAD[0] - frame.W * frame.SLOTS[0] == 192, "T3 tail is not 192 bits")


def check_alignment_word():
    print("alignment word: distance to its own shifts", flush=True)
    bits = frame.int_to_bits(frame.ALIGN_WORD, 64).astype(int)
    worst = 64
    for shift in range(1, 52):
        worst = min(worst, int(np.sum(bits[shift:] != bits[:64 - shift])))
    expect(worst >= 13, f"alignment word differs from a shift in only {worst} places")


def check_crc(rng):
    print("frame fields: packing and CRC by polynomial division", flush=True)
    for _ in range(200):
        fields = FrameFields(
            frame_count=int(rng.integers(1 << 16)),
            code=int(rng.integers(2)),
            next_code=int(rng.integers(2)),
            countdown=int(rng.integers(1024)),
            prev_words=int(rng.integers(422)),
        )
        value = fields.copy_value()
        expect(value >> 48 == crc_by_division(value & ((1 << 48) - 1)), f"CRC of {fields} differs")
        decoded, ok = frame.unpack_copy(value)
        expect(ok and decoded == fields, f"copy of {fields} does not unpack")
        expect((value >> 16 & 1) == fields.code and (value >> 18 & 0x3FF) == fields.countdown, "field positions")
        expect((value >> 28 & 0x1FF) == fields.prev_words and (value >> 37 & 0x7FF) == 0, "prev_words or reserved")
    _, ok = frame.unpack_copy(FrameFields(frame_count=5).copy_value() ^ 1 << 3)
    expect(not ok, "a damaged copy passes its CRC")


def slot_bit_place(code, slot, bit):
    info = frame.INFO[code]
    position = frame.OH_BITS + frame.W * slot + bit
    return position // info, position % info


def check_layout(rng):
    print("layout: overhead, slots, fill and line words", flush=True)
    for code in (gf.CODE_T3, gf.CODE_T4):
        fields = FrameFields(frame_count=77, code=code, next_code=code, prev_words=300)
        slot_words = [int(rng.integers(1 << 62)) << 450 | int(rng.integers(1 << 62)) for _ in range(frame.SLOTS[code])]
        slot_words[10] = None
        block = frame.encode_rows(
            frame.info_bits(fields, slot_words), code, np.zeros((frame.N, frame.N), dtype=np.uint8)
        )
        row0 = block[0]
        align = sum(int(row0[k]) << k for k in range(64))
        expect(align == frame.ALIGN_WORD, "alignment word is not in row 0 columns 0 to 63")
        copies = [sum(int(row0[64 * (c + 1) + k]) << k for k in range(64)) for c in range(3)]
        expect(copies == [fields.copy_value()] * 3, "copies are not in columns 64 to 255")
        for slot in rng.choice(frame.SLOTS[code], 30):
            for bit in rng.choice(frame.W, 8):
                row, col = slot_bit_place(code, int(slot), int(bit))
                want = 0 if slot_words[slot] is None else slot_words[slot] >> int(bit) & 1
                expect(block[row, col] == want, f"slot {slot} bit {bit} not at row {row} col {col}")
        if code == gf.CODE_T3:
            tail = block[:, :frame.INFO[code]].reshape(-1)[-192:]
            expect(not tail.any(), "T3 tail bits are not zero")
        read_back = frame.payload_words(block, code)
        expect(read_back[:10] == slot_words[:10] and read_back[10] == 0, "payload words do not read back")

        words = frame.block_words(block)
        stream = block.reshape(-1)
        for _ in range(200):
            word = int(rng.integers(frame.WORDS))
            bit = int(rng.integers(frame.W))
            expect((words[word] >> bit & 1) == stream[frame.W * word + bit], f"word {word} bit {bit} misplaced")
        expect(np.array_equal(frame.words_to_block(words), block), "line words do not rebuild the block")

    # At most one slot starts in a line word
    for code in (gf.CODE_T3, gf.CODE_T4):
        first = frame.SLOT_FIRST_WORD[code]
        expect(len(set(first.tolist())) == len(first), "two slots start in one line word")


def check_staircase(rng):
    print("staircase: sequence of blocks, syndromes and galois parity", flush=True)
    codes = [gf.CODE_T3, gf.CODE_T3, gf.CODE_T4, gf.CODE_T4, gf.CODE_T3]
    encoder = frame.Encoder()
    previous = np.zeros((frame.N, frame.N), dtype=np.uint8)
    galois_codes = {
        gf.CODE_T3: galois.BCH(1023, 993, extension_field=GF1024),
        gf.CODE_T4: galois.BCH(1023, 983, extension_field=GF1024),
    }
    for index, code in enumerate(codes):
        fields = FrameFields(frame_count=index, code=code, next_code=code)
        words = [int(rng.integers(1 << 62)) << int(rng.integers(450)) for _ in range(frame.SLOTS[code])]
        block = encoder.encode(fields, words)
        pair = frame.codewords(previous, block)
        syn = gf.syndromes(pair)
        expect(gf.syndrome_zero(syn, code).all(), f"pair ending in block {index} has nonzero syndromes")
        if code == gf.CODE_T3:
            expect(syn[:, 3].any(), "every T3 codeword has S7 = 0, which is unexpected")

        # Parity from galois systematic encoding of the shortened code
        info_len = gf.CW_LEN - frame.PARITY[code]
        rows = rng.choice(frame.N, 24, replace=False)
        parity = np.array(galois_codes[code].encode(GF2(pair[rows, :info_len]), output="parity"), dtype=np.uint8)
        expect(np.array_equal(parity, block[rows, frame.INFO[code]:]), f"block {index} parity differs from galois")
        previous = block


def main():
    rng = np.random.default_rng(21)
    start = time.time()
    check_constants()
    check_alignment_word()
    check_crc(rng)
    check_layout(rng)
    check_staircase(rng)
    print(f"test_frame: {len(failures)} failures in {time.time() - start:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        sys.exit(1)
