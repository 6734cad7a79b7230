"""Descriptor read and completion write errors stop the ring's fetching and set ERROR."""

from apy_model.block import (REG_IRQ_STATUS, RING_ERROR, RINGS, SQ_HEAD, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, NTT, PADD

SEED = 121
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
RING = 2
OTHER_RING = 5


def small_job(scenario, q):
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), PADD(1, 0, 0), HSTORE(1, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    completion_bit = 1 << RING
    error_bit = 1 << (RINGS + RING)

    # Second beat of entry 1 answers DECERR, so only entry 0 is fetched
    scenario.comment("descriptor read error")
    scenario.setup_ring(RING, context=23, size=2)
    entry = scenario.queue_base[RING] + 64
    scenario.error_range(entry + 32, entry + 63, 3)
    scenario.submit(RING, [small_job(scenario, q) for _ in range(3)])
    scenario.wait(RING)
    scenario.read(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.idle(2000)
    scenario.read(ring_register(RING, SQ_HEAD))

    # ERROR is read-only, the interrupt bit is W1C
    scenario.write(ring_register(RING, STATUS), RING_ERROR)
    scenario.read(ring_register(RING, STATUS), 0x1F)
    scenario.write(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.read(REG_IRQ_STATUS)

    # Other rings keep running
    scenario.setup_ring(OTHER_RING, context=24, size=1)
    scenario.submit(OTHER_RING, [small_job(scenario, q)])
    scenario.wait(OTHER_RING)
    scenario.write(REG_IRQ_STATUS, 1 << OTHER_RING)

    # Enabling again on fresh queues clears ERROR
    scenario.disable_ring(RING)
    scenario.setup_ring(RING, context=23, size=2)

    # Entry 1 of the completion queue answers SLVERR
    scenario.comment("completion write error")
    scenario.error_range(scenario.block.rings[RING].cq_base + 32,
                         scenario.block.rings[RING].cq_base + 63, 2)
    scenario.submit(RING, [small_job(scenario, q)])
    scenario.wait(RING)
    scenario.write(REG_IRQ_STATUS, completion_bit)
    scenario.submit(RING, [small_job(scenario, q)])
    scenario.wait(RING)

    # The failed record sets the error bit but no completion bit
    scenario.read(REG_IRQ_STATUS)
    scenario.submit(RING, [small_job(scenario, q)])
    scenario.idle(2000)
    scenario.read(ring_register(RING, SQ_HEAD))
    scenario.write(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.read(REG_IRQ_STATUS)
    scenario.disable_ring(RING)
