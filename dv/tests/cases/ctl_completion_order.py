"""Completion order of eight rings sharing one core, every record its own.

On one core a ring's jobs end in the order they were fetched, so each
completion entry has exactly one correct record.
"""

from apy_model.block import REG_IRQ_STATUS, SQ_HEAD, ring_register
from apy_model.isa import HLOAD, HSTORE, NTT, PADD

SEED = 437
CORES = 1
LANES = 2

WRAPPED = 7


def job(scenario, q, extra):
    program = [HLOAD(0, 0, 0), NTT(0)] + [PADD(0, 0, 0)] * extra + [HSTORE(0, 1, 0)]
    job = scenario.job(6, program, q=q, buffer_bytes=256)
    scenario.place_words(job.buffers[0], scenario.residues(64, q))
    return job


def build(scenario):
    q = scenario.prime(7, 20, 31)
    for profile in (2, 4):
        scenario.memory_profile(profile)
        for ring in range(WRAPPED):
            scenario.setup_ring(ring, context=240 + ring, size=3)
        scenario.setup_ring(WRAPPED, context=240 + WRAPPED, size=1)
        for ring in range(WRAPPED):
            scenario.submit(ring, [job(scenario, q, (ring + k) % 4) for k in range(6)])

        # Two entries, consumed one at a time, reused with the same descriptors
        pair = [job(scenario, q, k) for k in range(2)]
        for count in range(6):
            scenario.submit(WRAPPED, pair[count % 2:count % 2 + 1])
            scenario.wait(WRAPPED)
            scenario.consume(WRAPPED, count + 1)
        for ring in range(WRAPPED):
            scenario.wait(ring)
        scenario.read(ring_register(WRAPPED, SQ_HEAD))
        scenario.read(REG_IRQ_STATUS)
        scenario.write(REG_IRQ_STATUS, 0xFF)
        for ring in range(WRAPPED + 1):
            scenario.disable_ring(ring)
