"""Completion interrupt of one ring, masking of another, and W1C clearing."""

from apy_model.block import REG_IRQ_ENABLE, REG_IRQ_STATUS
from apy_model.isa import HLOAD, HSTORE, PSUB

SEED = 119
CORES = 1
LANES = 2

LOG2N = 7
N = 1 << LOG2N


def small_job(scenario, q):
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), HLOAD(1, 0, 4 * N), PSUB(2, 0, 1),
                               HSTORE(2, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(5, context=20, size=2)
    scenario.setup_ring(6, context=21, size=2)
    scenario.write(REG_IRQ_ENABLE, 1 << 5)

    # Masked ring first: status bit set, line stays low
    scenario.submit(6, [small_job(scenario, q)])
    scenario.wait(6)
    scenario.read(REG_IRQ_STATUS)

    scenario.submit(5, [small_job(scenario, q)])
    scenario.wait_irq()
    scenario.wait(5)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_STATUS, 1 << 5)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_STATUS, 1 << 6)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_ENABLE, 0)
