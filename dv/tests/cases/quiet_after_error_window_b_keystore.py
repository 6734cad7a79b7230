"""A KEYSTORE issuing its bursts when a write response of the transfer ahead fails offers no burst after it."""

from apy_model import programs

SEED = 542
CORES = 1
LANES = 2

ALIGNMENTS = [(delay, 0) for delay in range(126, 156)]


def build(scenario):
    programs.error_window(scenario, "write", "keystore", ALIGNMENTS)
