#!/usr/bin/env python3
# Counter, interrupt and reset trace check

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model.ctrlcheck import CtrlCheck  # noqa: E402
from plm_model.trace import run_checker  # noqa: E402

if __name__ == "__main__":
    sys.exit(run_checker("check_ctrl", CtrlCheck, sys.argv))
