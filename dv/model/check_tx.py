#!/usr/bin/env python3
# Transmit trace check

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model.txcheck import TxCheck  # noqa: E402
from plm_model.trace import run_checker  # noqa: E402

if __name__ == "__main__":
    sys.exit(run_checker("check_tx", TxCheck, sys.argv))
