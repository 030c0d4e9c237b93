#!/usr/bin/env python3
# Component decoder test vectors from galois

import argparse
import hashlib
import pathlib
import sys
import time

import numpy as np

M = 10
ORDER = (1 << M) - 1
CODEWORD_LENGTH = 960
CODES = {0: ("T3", 3, 993), 1: ("T4", 4, 983)}
STATUS = {"CLEAN": 0, "CORRECTED": 1, "FAILED": 2}

galois = None
GF = None
ALPHA = None
POWERS = None


def load_field():
    # Import galois only when vectors must be rebuilt, it takes seconds
    global galois, GF, ALPHA, POWERS
    import galois as module
    galois = module
    GF = galois.GF(2**M, irreducible_poly="x^10 + x^3 + 1")
    ALPHA = GF.primitive_element
    POWERS = ALPHA ** np.arange(ORDER)


def syndromes(degrees):
    # S_j over the error degrees, j = 1, 3, 5, 7
    degrees = np.asarray(degrees, dtype=np.int64)
    values = []
    for j in (1, 3, 5, 7):
        if degrees.size == 0:
            values.append(0)
        else:
            values.append(int(np.add.reduce(POWERS[(j * degrees) % ORDER])))
    return values


def expected_by_definition(degrees):
    # A pattern within the correction radius is the unique bounded-distance answer
    if not degrees:
        return "CLEAN", []
    if max(degrees) >= CODEWORD_LENGTH:
        return "FAILED", []
    return "CORRECTED", sorted(CODEWORD_LENGTH - 1 - degree for degree in degrees)


class Decoder:
    def __init__(self, code):
        name, self.t, k = CODES[code]
        self.bch = galois.BCH(ORDER, k)
        assert self.bch.t == self.t
        assert self.bch.extension_field.irreducible_poly == GF.irreducible_poly
        self.calls = 0

    def decode(self, degrees):
        # Decode the zero-padded word, then apply the shortening rule
        self.calls += 1
        word = galois.GF2.Zeros(ORDER)
        for degree in degrees:
            word[ORDER - 1 - degree] = 1
        decoded, errors = self.bch.decode(word, output="codeword", errors=True)
        if errors < 0:
            return "FAILED", []
        flipped = np.nonzero(np.asarray(decoded) != np.asarray(word))[0]
        found = [ORDER - 1 - int(index) for index in flipped]
        if len(found) != errors:
            raise RuntimeError("galois reported a different error count")
        if not found:
            return "CLEAN", []
        if max(found) >= CODEWORD_LENGTH:
            return "FAILED", []
        return "CORRECTED", sorted(CODEWORD_LENGTH - 1 - degree for degree in found)


def distinct_rows(rng, trials, width):
    rows = np.sort(rng.integers(0, ORDER, size=(trials, width)), axis=1)
    return rows[np.all(np.diff(rows, axis=1) != 0, axis=1)]


def corner_patterns(rng, count):
    # Patterns that reach the degenerate branches of a closed-form decoder
    patterns = []
    degrees = distinct_rows(rng, 200000, 4)
    s1, s3, s5, s7 = [np.add.reduce(POWERS[(j * degrees) % ORDER], axis=1) for j in (1, 3, 5, 7)]
    d3 = s1**3 + s3
    b3 = s1**5 + s5
    b4 = s7 + s1 * s3**2
    d4 = s3 * d3 + s1 * b3
    n2 = s1**8 + s1**5 * s3 + s3 * s5 + s1 * s7
    n3 = s1 * s3 * b3 + s1**2 * b4 + d3 * s3**2 + d3 * s1 * s5
    groups = {
        "four with s1 zero": np.nonzero(s1 == 0)[0],
        "four without square term": np.nonzero((s1 != 0) & (s1 * n3 * d4 == n2**2))[0],
    }
    for name, indices in groups.items():
        chosen = [[int(value) for value in degrees[index]] for index in indices[:count]]
        print(f"  corner {name}: {len(chosen)} patterns", flush=True)
        patterns.extend(chosen)

    # Complete random pairs to four errors with S1 = S5 = 0
    chosen = []
    candidates = np.arange(ORDER)
    while len(chosen) < count:
        pair = [int(value) for value in rng.choice(ORDER, size=2, replace=False)]
        target1 = POWERS[pair[0]] + POWERS[pair[1]]
        target5 = POWERS[(5 * pair[0]) % ORDER] + POWERS[(5 * pair[1]) % ORDER]
        third = POWERS[candidates]
        fourth = third + target1
        hits = np.nonzero((fourth != 0) & (third**5 + fourth**5 == target5))[0]
        for index in hits:
            pattern = sorted(set(pair + [int(index), int(np.log(fourth[index]))]))
            if len(pattern) == 4:
                chosen.append(pattern)
                break
    print(f"  corner four with s1 and s5 zero: {len(chosen)} patterns", flush=True)
    patterns.extend(chosen)

    # Three errors with S5 = S1^5
    three = distinct_rows(rng, 200000, 3)
    t1 = np.add.reduce(POWERS[three], axis=1)
    t5 = np.add.reduce(POWERS[(5 * three) % ORDER], axis=1)
    indices = np.nonzero(t1**5 == t5)[0]
    chosen = [[int(value) for value in three[index]] for index in indices[:count]]
    print(f"  corner three with s5 equal to s1^5: {len(chosen)} patterns", flush=True)
    patterns.extend(chosen)
    return patterns


def random_degrees(rng, weight, low=0, high=CODEWORD_LENGTH):
    return sorted(int(value) for value in rng.choice(np.arange(low, high), size=weight, replace=False))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-weight", type=int, default=400)
    parser.add_argument("--beyond", type=int, default=80)
    parser.add_argument("--cross-check", type=int, default=20)
    options = parser.parse_args()

    # Reuse the vectors when neither this script nor its options changed
    source = pathlib.Path(__file__).read_bytes()
    key = hashlib.sha256(source + repr(sorted(vars(options).items())).encode()).hexdigest()
    output = pathlib.Path(options.output)
    if output.exists() and output.read_text().split("\n", 1)[0] == key:
        print(f"{options.output} is up to date")
        print("TEST PASSED")
        return 0
    output.parent.mkdir(parents=True, exist_ok=True)

    start = time.time()
    load_field()
    rng = np.random.default_rng(options.seed)
    if ALPHA != GF(2):
        print("alpha is not the class of x")
        print("TEST FAILED")
        return 1

    vectors = []
    summary = {}
    problems = 0
    for code in CODES:
        name, t, _ = CODES[code]
        decoder = Decoder(code)
        cases = []
        print(f"{name}: building patterns", flush=True)

        # Every single error, inside and beyond the shortened length
        for degree in range(ORDER):
            cases.append(([degree], None))

        # Random weights inside the codeword
        for weight in range(t + 1):
            for _ in range(options.per_weight):
                cases.append((random_degrees(rng, weight), None))
        for weight in range(t + 1, 6):
            for _ in range(options.beyond):
                cases.append((random_degrees(rng, weight), "decode"))

        # One or more errors in the shortened positions
        for weight in range(1, t + 2):
            for _ in range(options.beyond if weight <= t else options.beyond // 2):
                shortened = int(rng.integers(1, weight + 1))
                pattern = random_degrees(rng, weight - shortened) + random_degrees(
                    rng, shortened, CODEWORD_LENGTH, ORDER)
                cases.append((sorted(pattern), None if weight <= t else "decode"))

        # Degenerate branches
        for pattern in corner_patterns(rng, 40):
            if len(pattern) <= t:
                cases.append((pattern, None))

        # Compare the rule above with galois on a sample
        sample = rng.choice(len(cases), size=options.cross_check, replace=False)
        for index in sample:
            degrees, how = cases[index]
            if how is None and decoder.decode(degrees) != expected_by_definition(degrees):
                print(f"{name}: galois disagrees on {degrees}")
                problems += 1

        print(f"{name}: decoding {sum(1 for _, how in cases if how)} patterns with galois", flush=True)
        for degrees, how in cases:
            status, positions = decoder.decode(degrees) if how else expected_by_definition(degrees)
            syn = syndromes(degrees)

            # T3 must ignore S7, so half of its vectors carry a random one
            if code == 0 and rng.random() < 0.5:
                syn[3] = int(rng.integers(0, ORDER + 1))

            vectors.append((code, syn, status, positions))
            summary[(name, status)] = summary.get((name, status), 0) + 1
        print(f"{name}: {len(cases)} vectors, {decoder.calls} galois decodes", flush=True)

    # Interleave the two codes
    order = rng.permutation(len(vectors))
    with open(output.with_suffix(".tmp"), "w") as handle:
        handle.write(f"{key}\n{len(vectors)}\n")
        for index in order:
            code, syn, status, positions = vectors[index]
            padded = positions + [0] * (4 - len(positions))
            fields = [code, *syn, STATUS[status], len(positions), *padded]
            handle.write(" ".join(str(value) for value in fields) + "\n")

    if problems:
        print("TEST FAILED")
        return 1
    output.with_suffix(".tmp").replace(output)

    for (name, status), count in sorted(summary.items()):
        print(f"  {name} {status}: {count}")
    print(f"wrote {len(vectors)} vectors to {options.output} in {time.time() - start:.0f} s")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
