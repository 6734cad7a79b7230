"""Words at or above q on both cores of two, then exact jobs on each."""

from apy_model import programs

SEED = 542
CORES = 2
LANES = 2


def build(scenario):
    programs.operands_above_q(scenario, rings=2)
