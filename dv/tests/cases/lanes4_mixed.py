"""Mixed program at N = 64, 256, 1,024 and 4,096 on 4 lanes."""

from apy_model import programs

SEED = 204
CORES = 1
LANES = 4


def build(scenario):
    scenario.setup_ring(0, context=34, size=3)
    jobs = [programs.mixed_job(scenario, log2n) for log2n in (6, 8, 10, 12)]
    scenario.submit(0, jobs)
    scenario.wait(0)
