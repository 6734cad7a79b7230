"""Two-entry ring: completion-space flow control, pointer wrap and phase bits."""

from apy_model.block import CQ_TAIL, SQ_HEAD, ring_register
from apy_model.isa import HLOAD, HSTORE, PADD

SEED = 117
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    ring = 4
    scenario.setup_ring(ring, context=12, size=1)
    jobs = []
    for _ in range(2):
        job = scenario.job(LOG2N, [HLOAD(0, 0, 0), PADD(1, 0, 0), HSTORE(1, 1, 0)], q=q)
        scenario.place_words(job.buffers[0], scenario.residues(N, q))
        jobs.append(job)

    # Fill both completion entries, then queue two more that must wait
    scenario.submit(ring, jobs)
    scenario.wait(ring)
    scenario.submit(ring, jobs)
    scenario.idle(3000)
    scenario.read(ring_register(ring, SQ_HEAD))
    scenario.read(ring_register(ring, CQ_TAIL))

    # Each consumed entry lets exactly one more job through
    scenario.consume(ring, 1)
    scenario.wait(ring)
    scenario.consume(ring, 3)
    scenario.wait(ring)

    # Fifth job lands in entry 0 again with the phase back at 1
    scenario.submit(ring, jobs[:1])
    scenario.wait(ring)
