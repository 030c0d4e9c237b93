#!/usr/bin/env python3
# Counter, interrupt and reset trace check

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from plm_model import ctrlcheck  # noqa: E402
from plm_model.ctrlcheck import CtrlCheck  # noqa: E402
from plm_model.trace import run_checker  # noqa: E402
from plm_model.txcheck import TxCheck  # noqa: E402


def pulse_edges(trace):
    """Edges that follow a reset pulse between two edges, traced as a low and a high H line there."""
    heads = trace.of_kind("H")
    return {first.edge for first, second in zip(heads, heads[1:])
            if first.edge == second.edge and first.fields[0] == "0" and second.fields[0] == "1"}


class PulseTxCheck(TxCheck):
    """Transmit replay that clears the model before the edge after a reset pulse.

    The replay takes one rst_ni value an edge, the last H line, so without this it would run
    through a pulse that no edge samples, although the pulse clears the block.
    """

    def run(self):
        self.pulses = pulse_edges(self.trace)
        return super().run()

    def _check_line(self, model, edge, rst_high, lines, seen_lines):
        if edge in self.pulses:
            model.step(edge, False)
        super()._check_line(model, edge, rst_high, lines, seen_lines)


if __name__ == "__main__":
    # Give the control check the transmit replay that follows pulses
    ctrlcheck.TxCheck = PulseTxCheck
    sys.exit(run_checker("check_ctrl", CtrlCheck, sys.argv))
