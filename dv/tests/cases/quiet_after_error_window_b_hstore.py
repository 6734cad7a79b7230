"""An HSTORE issuing its bursts when a write response of the transfer ahead fails offers no burst after it."""

from apy_model import programs

SEED = 541
CORES = 1
LANES = 2

ALIGNMENTS = [(delay, 0) for delay in range(64, 84)]


def build(scenario):
    programs.error_window(scenario, "write", "hstore", ALIGNMENTS)
