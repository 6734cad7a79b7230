"""An HSTORE issuing its bursts when a read beat of the transfer ahead fails offers no burst after it."""

from apy_model import programs

SEED = 545
CORES = 1
LANES = 2

ALIGNMENTS = [(delay, 112 + beat) for delay in (160, 176) for beat in range(16)]


def build(scenario):
    programs.error_window(scenario, "read", "hstore", ALIGNMENTS)
