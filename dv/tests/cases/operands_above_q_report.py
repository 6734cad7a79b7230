"""Words at or above q on every core of the default build, then exact jobs on each."""

from apy_model import programs

SEED = 543
CORES = 8
LANES = 4


def build(scenario):
    programs.operands_above_q(scenario, rings=8)
