"""Two instructions back to back, independent or sharing a slot, buffer or key, on 4 lanes."""

from apy_model import programs

SEED = 244
CORES = 1
LANES = 4


def build(scenario):
    scenario.setup_ring(0, context=64, size=5)
    for log2n in (6, 8,):
        scenario.submit(0, programs.pair_jobs(scenario, log2n))
        scenario.wait(0)
