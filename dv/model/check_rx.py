#!/usr/bin/env python3
# Receive trace check

import pathlib
import sys
import time
import traceback

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model.rxcheck import RxCheck  # noqa: E402
from plm_model.trace import TraceError, parse_file  # noqa: E402


def main():
    if len(sys.argv) != 2:
        print("usage: check_rx.py <directory holding trace.txt>")
        print("TEST FAILED")
        return 2
    path = pathlib.Path(sys.argv[1]) / "trace.txt"
    start = time.time()
    print(f"check_rx: reading {path}", flush=True)
    try:
        trace = parse_file(path)
        failures = RxCheck(trace).run()
    except (OSError, TraceError) as error:
        print(f"check_rx: {error}")
        print("TEST FAILED")
        return 1
    except Exception:
        traceback.print_exc()
        print("TEST FAILED")
        return 1

    for text in failures[:5]:
        print(text)
    if len(failures) > 5:
        print(f"check_rx: {len(failures) - 5} more failures")
    print(f"check_rx: {len(failures)} failures in {time.time() - start:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
