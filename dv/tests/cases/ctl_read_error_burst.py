"""A descriptor read fails while later reads of its ring are in flight; those are dropped too."""

from apy_model.block import (CQ_TAIL, REG_IRQ_STATUS, RINGS, SQ_HEAD, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, NTT

SEED = 131
CORES = 2
LANES = 2

LOG2N = 6
N = 1 << LOG2N
RING = 4
OTHER_RING = 6
FAILING = 6


def short_job(scenario, q, tag):
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q, tag=tag)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)

    # Slow host memory keeps all four reads in flight behind the failing one
    scenario.memory_profile(2)
    scenario.setup_ring(RING, context=41, size=4)
    scenario.setup_ring(OTHER_RING, context=42, size=4)
    entry = scenario.queue_base[RING] + 64 * FAILING
    scenario.error_range(entry, entry + 31, 2)

    # Both rings submit at once, so the other ring's reads share the port
    scenario.submit(OTHER_RING, [short_job(scenario, q, 0x0C7E0006) for _ in range(6)])
    scenario.submit(RING, [short_job(scenario, q, 0x0C7E0004) for _ in range(12)])
    scenario.wait(RING)
    scenario.wait(OTHER_RING)
    scenario.idle(2000)
    scenario.read(ring_register(RING, SQ_HEAD))
    scenario.read(ring_register(RING, CQ_TAIL))
    scenario.read(ring_register(RING, STATUS), 0x1F)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_STATUS, (1 << RING) | (1 << (RINGS + RING)) | (1 << OTHER_RING))

    # The other ring fetches on while this one stays stopped
    scenario.consume(OTHER_RING, 6)
    scenario.submit(OTHER_RING, [short_job(scenario, q, 0x0C7E0006) for _ in range(4)])
    scenario.wait(OTHER_RING)
    scenario.read(ring_register(RING, SQ_HEAD))
    scenario.disable_ring(RING)
    scenario.disable_ring(OTHER_RING)
