"""Key and host words at or above q through every arithmetic instruction, then exact jobs."""

from apy_model import programs

SEED = 541
CORES = 1
LANES = 2


def build(scenario):
    programs.operands_above_q(scenario, rings=1)
