"""One seed address and q read under layer counts 7 and 8, as in design-review case 3."""

from apy_model import programs

SEED = 108
CORES = 1
LANES = 2


def build(scenario):
    log2n = 8
    q = scenario.prime(10, 16, 31)
    scenario.setup_ring(0, context=5, size=2)
    first = programs.transform_job(scenario, log2n, q=q, layers=7)
    second = programs.transform_job(scenario, log2n, q=q, layers=8,
                                    seed_addr=first.descriptor.seed_addr)
    proper = programs.transform_job(scenario, log2n, q=q, layers=8)
    again = programs.transform_job(scenario, log2n, q=q, layers=7,
                                   seed_addr=first.descriptor.seed_addr)
    scenario.submit(0, [first, second, proper, again])
    scenario.wait(0)
