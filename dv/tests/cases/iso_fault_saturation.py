"""A job of 256 KLOADs of free lines: 65,536 faults saturate the count at 65,535."""

from apy_model.isa import KLOAD

SEED = 619
CORES = 1
LANES = 2

LOG2N = 12


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.setup_ring(0, context=86, size=1)
    program = [KLOAD(index % 3, 4096 - 256 - (index % 2) * 16) for index in range(256)]
    scenario.submit(0, [scenario.job(LOG2N, program, q=q)])
    scenario.wait(0)
