#!/usr/bin/env python3
# Field, syndrome and component decoder self-test

import argparse
import pathlib
import sys
import time
import traceback

import galois
import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import frame, gf  # noqa: E402

GF1024 = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
GF2 = galois.GF(2)
SHORTEN = 1023 - gf.CW_LEN

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"  FAIL {text}", flush=True)


def check_field():
    print("field: tables against galois", flush=True)
    alpha = GF1024.primitive_element
    expect(int(alpha) == 2, "alpha is not the class of x")
    powers = alpha ** np.arange(gf.ORDER)
    expect(np.array_equal(np.array(powers, dtype=np.int64), gf.EXP[:gf.ORDER]), "EXP table differs from galois")
    values = np.arange(1, 1024)
    expect(np.array_equal(gf.LOG[values], np.array(np.log(GF1024(values)), dtype=np.int64)), "LOG table differs")
    rng = np.random.default_rng(3)
    lhs = rng.integers(0, 1024, 5000)
    rhs = rng.integers(0, 1024, 5000)
    product = np.array(GF1024(lhs) * GF1024(rhs), dtype=np.int64)
    expect(np.array_equal(gf.gf_mul(lhs, rhs), product), "multiplication differs from galois")


def check_generators():
    print("codes: generators are m1 m3 m5 and m1 m3 m5 m7", flush=True)
    for code, name, k in ((gf.CODE_T3, "T3", 993), (gf.CODE_T4, "T4", 983)):
        bch = galois.BCH(1023, k, extension_field=GF1024)
        expect(int(bch.generator_poly) == frame.GENERATOR[code], f"{name} generator differs from galois BCH(1023, {k})")
    product = galois.Poly([1], field=GF2)
    for power, value in ((1, 0x409), (3, 0x40F), (5, 0x50D), (7, 0x7F9)):
        minimal = (GF1024.primitive_element ** power).minimal_poly()
        expect(int(minimal) == value, f"minimal polynomial of alpha^{power} is 0x{int(minimal):x}, not 0x{value:x}")
        product = product * minimal
    expect(int(product) == frame.GENERATOR[gf.CODE_T4], "m1 m3 m5 m7 differs from the T4 generator")


def check_syndromes(rng):
    print("syndromes: against galois polynomial evaluation", flush=True)
    words = rng.integers(0, 2, (20, gf.CW_LEN))
    ours = gf.syndromes(words)
    for index, word in enumerate(words):
        poly = galois.Poly(GF1024(word.astype(np.int64)))
        theirs = [int(poly(GF1024.primitive_element ** power)) for power in gf.SYN_POWERS]
        expect(list(ours[index]) == theirs, f"syndromes of word {index} differ")


def galois_code(code):
    return galois.BCH(1023, 993 if code == gf.CODE_T3 else 983, extension_field=GF1024)


def shortened_cases(bch, code, rng, count):
    """Received words whose nearest full-length codeword differs in a shortened position."""
    t = gf.T_OF_CODE[code]
    words = []
    generator = bch.generator_poly
    for _ in range(count):
        in_short = int(rng.integers(1, t + 1))
        degrees = rng.choice(np.arange(gf.CW_LEN, 1023), in_short, replace=False)
        real = rng.choice(gf.CW_LEN, t - in_short, replace=False)
        remainder = galois.Poly.Degrees(degrees.tolist(), field=GF2) % generator
        word = np.zeros(gf.CW_LEN, dtype=np.int64)
        for degree in remainder.nonzero_degrees:
            word[gf.CW_LEN - 1 - degree] ^= 1
        word[real] ^= 1
        words.append(word)
    return np.array(words)


def compare_with_galois(code, rng, per_weight, short_count):
    name = "T3" if code == gf.CODE_T3 else "T4"
    bch = galois_code(code)
    info = gf.CW_LEN - frame.PARITY[code]
    received = []
    labels = []
    for weight in range(6):
        messages = GF2.Random((per_weight, info), seed=int(rng.integers(1 << 30)))
        codewords = np.array(bch.encode(messages), dtype=np.int64)
        for row in codewords:
            row[rng.choice(gf.CW_LEN, weight, replace=False)] ^= 1
            received.append(row)
            labels.append(f"{weight} errors")
    for word in shortened_cases(bch, code, rng, short_count):
        received.append(word)
        labels.append("shortened position")
    received = np.array(received)

    start = time.time()
    decoded, counts = bch.decode(GF2(received), output="codeword", errors=True)
    decoded = np.array(decoded, dtype=np.int64)
    print(f"  {name}: galois decoded {len(received)} words in {time.time() - start:.1f} s", flush=True)

    status, positions = gf.decode(gf.syndromes(received), code)
    agree = 0
    galois_failed = 0
    for index, label in enumerate(labels):
        ours = received[index].copy()
        ours[positions[index][positions[index] >= 0]] ^= 1
        if counts[index] < 0:
            galois_failed += 1
            ok = status[index] == gf.DEC_FAILED
        elif counts[index] == 0:
            ok = status[index] == gf.DEC_CLEAN
        else:
            ok = status[index] == gf.DEC_CORRECTED and np.array_equal(ours, decoded[index])
        agree += ok
        expect(ok, f"{name} word {index} ({label}): galois count {counts[index]}, model status {status[index]}")
    short_failed = int(np.sum(counts[-short_count:] < 0)) if short_count else 0
    expect(short_failed == short_count, f"{name}: galois corrected {short_count - short_failed} shortened-position words")
    print(f"  {name}: {agree} of {len(labels)} agree, {galois_failed} decoder failures", flush=True)


def bulk_consistency(code, rng, count):
    name = "T3" if code == gf.CODE_T3 else "T4"
    t = gf.T_OF_CODE[code]
    for weight in range(6):
        patterns = np.array([rng.choice(gf.CW_LEN, weight, replace=False) for _ in range(count)]).reshape(count, weight)
        words = np.zeros((count, gf.CW_LEN), dtype=np.int64)
        for index, pattern in enumerate(patterns):
            words[index, pattern] = 1
        status, positions = gf.decode(gf.syndromes(words), code)
        for index in range(count):
            found = positions[index][positions[index] >= 0]
            if weight <= t:
                good = sorted(found.tolist()) == sorted(patterns[index].tolist())
                expect(good, f"{name}: {weight}-error pattern {patterns[index].tolist()} decoded to {found.tolist()}")
            elif status[index] == gf.DEC_CORRECTED:
                fixed = words[index].copy()
                fixed[found] ^= 1
                expect(gf.syndrome_zero(gf.syndromes(fixed), code), f"{name}: miscorrection leaves a nonzero syndrome")
        counts = np.bincount(status, minlength=3)
        print(f"  {name} {weight} errors: clean {counts[0]}, corrected {counts[1]}, failed {counts[2]}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--per-weight", type=int, default=20)
    parser.add_argument("--bulk", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=11)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    start = time.time()

    check_field()
    check_generators()
    check_syndromes(rng)
    print("decoder: against galois on shortened words", flush=True)
    for code in (gf.CODE_T3, gf.CODE_T4):
        compare_with_galois(code, rng, options.per_weight, options.per_weight)
    print("decoder: bulk patterns of 0 to 5 errors", flush=True)
    for code in (gf.CODE_T3, gf.CODE_T4):
        bulk_consistency(code, rng, options.bulk)

    print(f"test_bch: {len(failures)} failures in {time.time() - start:.1f} s")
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
