#!/usr/bin/env python3
# Staircase encoder golden model and trace checker

import pathlib
import sys

import galois
import numpy as np

N = 480
LINE_W = 512
CW_LEN = 2 * N
ENC_LATENCY = 4
CODE_NAMES = {0: "T3", 1: "T4"}
GENERATORS = {0: 0x50A91113, 1: 0x182EBE91E9B}
PARITY_BITS = {0: 30, 1: 40}
SYNDROMES = {0: (1, 3, 5), 1: (1, 3, 5, 7)}
MINIMAL_POLYS = {1: 0x409, 3: 0x40F, 5: 0x50D, 7: 0x7F9}

GF = galois.GF(2**10, irreducible_poly=0x409)
GF2 = galois.GF(2)
ALPHA = GF(2)


class CheckError(Exception):
    pass


def check_constants():
    # Rebuild the generators from the minimal polynomials of alpha^j
    for power, value in MINIMAL_POLYS.items():
        found = int((ALPHA**power).minimal_poly())
        if found != value:
            raise CheckError(f"minimal polynomial of alpha^{power} is {found:#x}, not {value:#x}")
    for code, powers in SYNDROMES.items():
        product = galois.Poly.One(field=GF2)
        for power in powers:
            product *= (ALPHA**power).minimal_poly()
        if int(product) != GENERATORS[code]:
            raise CheckError(f"{CODE_NAMES[code]} generator is {int(product):#x}")
        if product.degree != PARITY_BITS[code]:
            raise CheckError(f"{CODE_NAMES[code]} generator has degree {product.degree}")
    print("generators match m1 m3 m5 and m1 m3 m5 m7 from galois")


GENERATOR_POLYS = {code: galois.Poly.Int(value, field=GF2) for code, value in GENERATORS.items()}


def row_parity(code, column_part, row_part):
    # Divide the information part by the generator, position p has degree 959 - p
    word = np.concatenate([column_part, row_part]).astype(np.uint8)
    remainder = galois.Poly(GF2(word), field=GF2) % GENERATOR_POLYS[code]
    return int(remainder)


def encode_row(code, column_part, info_row):
    # Mask the parity columns and place the remainder, x^k in column 479 - k
    parity_bits = PARITY_BITS[code]
    row = info_row.copy()
    row[N - parity_bits:] = 0
    remainder = row_parity(code, column_part, row)
    for k in range(parity_bits):
        row[N - 1 - k] = (remainder >> k) & 1
    return row


def syndrome_matrix(power):
    degrees = (CW_LEN - 1 - np.arange(CW_LEN)) * power
    return ALPHA ** degrees


SYNDROME_MATRICES = {power: syndrome_matrix(power) for power in (1, 3, 5, 7)}


def check_codewords(code, previous, block, label):
    # Every codeword is a column of the previous block followed by a row of this one
    words = GF(np.concatenate([previous.T, block], axis=1).astype(np.int64))
    for power in SYNDROMES[code]:
        syndromes = words @ SYNDROME_MATRICES[power]
        bad = np.flatnonzero(syndromes != 0)
        if bad.size:
            raise CheckError(f"{label}: S{power} nonzero in codeword {bad[0]} ({bad.size} codewords)")


def hex_to_bits(text, width):
    value = int(text, 16)
    raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:width].copy()


def bits_to_int(bits):
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def parse_trace(path):
    # Split the trace into reset epochs of rows and line samples
    epochs = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            kind = fields[0]
            if kind == "R":
                int(fields[1])
                current = None
                continue
            if current is None:
                current = {"rows": [], "line": {}}
                epochs.append(current)
            if kind == "L" and len(fields) == 9:
                cycle, lane, row, first, code, flip, flip_col = (int(value) for value in fields[1:8])
                current["rows"].append({
                    "cycle": cycle, "lane": lane, "row": row, "first": first, "code": code,
                    "flip": flip, "flip_col": flip_col, "bits": hex_to_bits(fields[8], N)})
            elif kind == "W" and len(fields) == 3:
                current["line"][int(fields[1])] = int(fields[2], 16)
            elif kind == "I" and len(fields) == 2:
                current["line"][int(fields[1])] = None
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise CheckError(f"unparsed trace line {number}: {line[:60]}")
    return epochs


def split_frames(rows):
    # Group rows into frames and check the cadence the testbench promised
    frames = []
    rows = sorted(rows, key=lambda entry: (entry["cycle"], entry["lane"]))
    for entry in rows:
        if entry["row"] == 0:
            frames.append([])
        if not frames:
            raise CheckError(f"epoch starts with row {entry['row']}")
        frame = frames[-1]
        if entry["row"] != len(frame):
            raise CheckError(f"row {entry['row']} at cycle {entry['cycle']} out of order")
        frame.append(entry)
    return frames


def expected_words(frames):
    # Encode every presented row and cut the line into words with their leave cycles
    previous = np.zeros((N, N), dtype=np.uint8)
    words = {}
    clean_blocks = []
    for index, frame in enumerate(frames):
        code = frame[0]["code"]
        clean = np.zeros((N, N), dtype=np.uint8)
        line = np.zeros((N, N), dtype=np.uint8)
        for entry in frame:
            row = entry["row"]
            clean[row] = encode_row(code, previous[:, row], entry["bits"])
            line[row] = clean[row]
            if entry["flip"]:
                line[row, entry["flip_col"]] ^= 1
        stream = line.reshape(-1)
        for word in range(N * N // LINE_W):
            last_row = (LINE_W * word + LINE_W - 1) // N
            if last_row >= len(frame):
                break
            cycle = frame[last_row]["cycle"] + ENC_LATENCY
            words[cycle] = (index, word, bits_to_int(stream[LINE_W * word:LINE_W * (word + 1)]))
        print(f"  frame {index} {CODE_NAMES[code]}: {len(frame)} rows encoded", flush=True)
        clean_blocks.append(clean)
        previous = clean
    return words, clean_blocks


def check_epoch(number, epoch):
    frames = split_frames(epoch["rows"])
    print(f"epoch {number}: {len(frames)} frames, {len(epoch['line'])} line samples", flush=True)
    words, _ = expected_words(frames)

    # Compare every line sample with the golden words
    matched = {}
    for cycle, data in sorted(epoch["line"].items()):
        if cycle in words:
            frame, word, value = words[cycle]
            if data is None:
                raise CheckError(f"cycle {cycle}: valid low, expected word {word} of frame {frame}")
            if data != value:
                diff = data ^ value
                positions = [bit for bit in range(LINE_W) if (diff >> bit) & 1][:8]
                raise CheckError(f"cycle {cycle}: word {word} of frame {frame} differs at bits {positions}")
            matched.setdefault(frame, {})[word] = data
        elif data is not None:
            raise CheckError(f"cycle {cycle}: unexpected valid line word")
    total = sum(len(entry) for entry in matched.values())
    print(f"  {total} line words match the golden model", flush=True)

    # Check the codewords of every complete frame as it left the encoder
    previous = np.zeros((N, N), dtype=np.uint8)
    checked = 0
    for index, frame in enumerate(frames):
        if len(frame) < N or len(matched.get(index, {})) < N * N // LINE_W:
            break
        stream = np.concatenate([hex_to_bits(f"{matched[index][word]:x}", LINE_W)
                                 for word in range(N * N // LINE_W)])
        block = stream.reshape(N, N).copy()
        for entry in frame:
            if entry["flip"]:
                block[entry["row"], entry["flip_col"]] ^= 1
        check_codewords(frame[0]["code"], previous, block, f"epoch {number} frame {index}")
        previous = block
        checked += 1
    print(f"  {checked} complete frames have zero syndromes in every codeword", flush=True)
    return total, checked


def main():
    if len(sys.argv) != 2:
        print("usage: stair_golden.py <simulation folder>")
        print("TEST FAILED")
        return 1
    trace = pathlib.Path(sys.argv[1]) / "trace.txt"
    try:
        check_constants()
        if not trace.exists():
            raise CheckError(f"no trace at {trace}")
        epochs = parse_trace(trace)
        if not epochs:
            raise CheckError("trace holds no epoch")
        words = frames = 0
        for number, epoch in enumerate(epochs):
            epoch_words, epoch_frames = check_epoch(number, epoch)
            words += epoch_words
            frames += epoch_frames
        if words == 0 or frames == 0:
            raise CheckError("no complete frame was checked")
    except CheckError as error:
        print(f"ERROR: {error}")
        print("TEST FAILED")
        return 1
    print(f"{words} words and {frames} frames checked")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
