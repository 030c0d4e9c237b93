#!/usr/bin/env python3
# Receive lines through the frame-count wrap

import argparse
import pathlib
import sys
import traceback

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import gf, rxgen  # noqa: E402
from plm_model.rxline import receive_stream  # noqa: E402

T3 = gf.CODE_T3
T4 = gf.CODE_T4
LOCK_FRAME = 2

# The lock block and the two after it, whose older pairs were never decoded, may be flagged
EXCUSED_BLOCKS = 2

# Name, start count, frames, first code, (announce index, switch index), bit error rate, seed.
# The counts run from the start count through 65535 to 0, and the switch frame comes after the wrap.
LINES = [
    ("rx_wrap_switch", 65515, 44, T3, (8, 26), 1.0e-3, 61),
    ("rx_wrap_switch_zero", 65510, 44, T4, (9, 26), 1.0e-3, 62),
]


def check_line(name, line, switch_index):
    """Compare the model's receive result with the frames as sent, and return the problems."""
    problems = []
    result = receive_stream(line.stream, 5)
    if result is None:
        return [f"{name}: the model never locks"]
    if result.lock_bit != line.frame_start(LOCK_FRAME):
        problems.append(f"{name}: lock block at bit {result.lock_bit}, expected frame {LOCK_FRAME}")
    for delivery in result.deliveries:
        number = delivery.index + LOCK_FRAME
        code = result.codes[delivery.index]
        if code != line.codes[number]:
            problems.append(f"{name}: block {delivery.index} (count {line.fields[number].frame_count}) "
                            f"in T{3 + code}, sent in T{3 + line.codes[number]}")
        elif delivery.index <= EXCUSED_BLOCKS and delivery.bad:
            continue
        elif delivery.bad or delivery.words != line.payloads[number]:
            problems.append(f"{name}: block {delivery.index} (count {line.fields[number].frame_count}) "
                            f"differs from what was sent, flag {int(delivery.bad)} {delivery.reasons}")
    taken = [index for index, text in result.framing.events if "taken" in text]
    if taken != [switch_index - LOCK_FRAME]:
        problems.append(f"{name}: switch taken at blocks {taken}, expected {switch_index - LOCK_FRAME}")
    print(f"gen_rx_line: {name}: {len(result.deliveries)} blocks delivered by the model, events "
          f"{result.framing.events}", flush=True)
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="folder for the line files, one per test")
    options = parser.parse_args()
    folder = pathlib.Path(options.folder)
    folder.mkdir(parents=True, exist_ok=True)
    problems = []
    for name, first_count, frames, first_code, switch, ber, seed in LINES:
        rng = np.random.default_rng(seed)
        fields = rxgen.switch_fields(first_count, frames, first_code, switch)
        line = rxgen.build_line(fields, rng, int(rng.integers(0, 512)), ber)
        print(f"gen_rx_line: {name}: counts {fields[0].frame_count} to {fields[-1].frame_count}, "
              f"T{3 + first_code} to T{4 - first_code} at count {fields[switch[1]].frame_count}, "
              f"announced from count {fields[switch[0]].frame_count}, offset {line.offset} bits, "
              f"{line.flipped} bits flipped", flush=True)
        problems += check_line(name, line, switch[1])
        path = folder / f"{name}.hex"
        rxgen.write_hex(path, line.words())
        print(f"gen_rx_line: {name}: {len(line.words())} line words written to {path}", flush=True)

    for problem in problems:
        print(f"  FAIL {problem}")
    print("TEST FAILED" if problems else "TEST PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        sys.exit(1)
