"""An HLOAD issuing its bursts when a read beat of the transfer ahead fails offers no burst after it."""

from apy_model import programs

SEED = 547
CORES = 1
LANES = 2

ALIGNMENTS = [(delay, beat) for delay in (40, 56) for beat in range(16)]


def build(scenario):
    programs.error_window(scenario, "read", "hload", ALIGNMENTS)
