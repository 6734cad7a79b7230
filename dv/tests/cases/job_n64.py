"""Mixed program at N = 64: transfers, three transforms and pointwise operations."""

from apy_model import programs

SEED = 101
CORES = 1
LANES = 2


def build(scenario):
    scenario.setup_ring(0, context=1, size=2)
    job = programs.mixed_job(scenario, 6)
    scenario.submit(0, [job])
    scenario.wait(0)
