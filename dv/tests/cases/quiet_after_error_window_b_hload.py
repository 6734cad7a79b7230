"""An HLOAD issuing its bursts when a write response of the transfer ahead fails offers no burst after it."""

from apy_model import programs

SEED = 543
CORES = 1
LANES = 2

ALIGNMENTS = [(delay, 0) for delay in range(32, 60)]


def build(scenario):
    programs.error_window(scenario, "write", "hload", ALIGNMENTS)
