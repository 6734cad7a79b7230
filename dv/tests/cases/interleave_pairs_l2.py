"""Two instructions back to back, independent or sharing a slot, buffer or key, on 2 lanes."""

from apy_model import programs

SEED = 242
CORES = 1
LANES = 2


def build(scenario):
    scenario.setup_ring(0, context=62, size=5)
    for log2n in (8,):
        scenario.submit(0, programs.pair_jobs(scenario, log2n))
        scenario.wait(0)
