#!/usr/bin/env python3
# Window memory bank plan of the receive core

import argparse
import sys

N = 480
W = 512
WORDS = N * N // W
BANKS = 32
SLOTS = 8


def rows_completing(word):
    """Rows whose last bit lies in aligned word `word`."""
    return [row for row in range(N) if (N * row + N - 1) // W == word]


def rows_starting(word):
    """Rows whose first bit lies in aligned word `word`, read by the deframer."""
    return [row for row in range(N) if (N * row) // W == word]


def bank(slot, halfrow):
    return (halfrow + 16 * (slot % 2)) % BANKS


def halves(rows):
    return [half for row in rows for half in (2 * row, 2 * row + 1)]


def check(lag, drift, arriving_slot):
    delivering_slot = (arriving_slot + 1) % SLOTS
    count_slot = (arriving_slot + 2) % SLOTS
    problems = []
    for word in range(WORDS):
        users = [(bank(arriving_slot, half), "arrival") for half in halves(rows_completing(word))]

        # Delivery replays B(m-7), and the tail of B(m-8) in the slot now arriving
        replay = word - lag - drift
        if replay >= 0:
            read_slot = delivering_slot
        else:
            replay += WORDS
            read_slot = arriving_slot
        reads = halves(rows_starting(replay))

        # Row 0 of B(m-6) at word 1, row 0 of B(m-7) at word 2
        extra = []
        if word == 1:
            extra = [(count_slot, half) for half in (0, 1)]
        if word == 2:
            extra = [(delivering_slot, half) for half in (0, 1)]
        if len(reads) + len(extra) > 4:
            problems.append(f"word {word}: {len(reads) + len(extra)} read lanes")
        users += [(bank(read_slot, half), "delivery") for half in reads]
        users += [(bank(slot, half), "overhead") for slot, half in extra]

        banks = [entry[0] for entry in users]
        if len(set(banks)) != len(banks):
            problems.append(f"word {word}: bank collision {users}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lag", type=int, default=4)
    parser.add_argument("--max-drift", type=int, default=3)
    # A slip one word late puts the replay one word ahead until the block ends
    parser.add_argument("--min-drift", type=int, default=-1)
    options = parser.parse_args()

    failures = 0
    for drift in range(options.min_drift, options.max_drift + 1):
        for slot in range(SLOTS):
            problems = check(options.lag, drift, slot)
            print(f"lag {options.lag} drift {drift} arriving slot {slot}: {len(problems)} problems", flush=True)
            for problem in problems[:5]:
                print("  " + problem)
            failures += len(problems)
    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
