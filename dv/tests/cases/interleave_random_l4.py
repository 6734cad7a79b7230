"""Random legal programs over every instruction on 4 lanes, the model read sequentially."""

from apy_model import programs

SEED = 254
CORES = 1
LANES = 4


def build(scenario):
    q = scenario.prime(9, 20, 31)
    scenario.setup_ring(0, context=74, size=3)
    jobs = [programs.random_job(scenario, log2n, q, key_base=512 * k)
            for k, log2n in enumerate((6, 8, 6, 8, 7))]
    scenario.submit(0, jobs)
    scenario.wait(0)
