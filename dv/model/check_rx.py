#!/usr/bin/env python3
# Receive trace check

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model.rxcheck import RxCheck  # noqa: E402
from plm_model.trace import run_checker  # noqa: E402

if __name__ == "__main__":
    sys.exit(run_checker("check_rx", RxCheck, sys.argv))
