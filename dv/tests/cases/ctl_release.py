"""Releases of a context whose jobs are queued and completing on two rings, beside three others.

CONTEXT cannot change until a ring is idle, so the refusal for a bound
context also covers every fetched job of it that has not completed.
"""

from apy_model import programs
from apy_model.block import (CONTEXT, CQ_TAIL, REG_ERROR, REG_RELEASE, SQ_HEAD, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, NTT, PMUL

SEED = 433
CORES = 8
LANES = 4

LOG2N = 6
N = 1 << LOG2N
LINES = N // 16
SHARED = 170
SWEPT = 171
SPARE = 172
KEY_RINGS = (0, 1)
LOADER = 2
OTHERS = (5, 6, 7)
SHARED_LINE = 64
SWEPT_LINE = 128


def load_keys(scenario, ring, line, q):
    job = scenario.job(LOG2N, [KEYLOAD(line, 0, 0)], q=q, buffer_bytes=4 * N)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    scenario.submit(ring, [job])
    scenario.wait(ring)


def key_jobs(scenario, count, q):
    program = [KLOAD(1, SHARED_LINE), HLOAD(0, 0, 0), NTT(0), PMUL(2, 0, 1), HSTORE(2, 1, 0)]
    return programs.stream_jobs(scenario, count, log2n=LOG2N, q=q, program=program)


def refused(scenario, context):
    scenario.release(context)
    scenario.read(REG_ERROR)
    scenario.write(REG_ERROR, 1)
    scenario.read(REG_RELEASE)


def quiet(scenario, ring):
    """Disable, wait for idle and read CQ_TAIL in the access after."""
    scenario.disable_ring(ring)
    scenario.read(ring_register(ring, CQ_TAIL))
    scenario.read(ring_register(ring, SQ_HEAD))


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.memory_profile(2)

    # Keys of both contexts, the swept one loaded from a ring that then moves on
    for ring in KEY_RINGS:
        scenario.setup_ring(ring, context=SHARED, size=4)
    load_keys(scenario, 0, SHARED_LINE, q)
    scenario.setup_ring(LOADER, context=SWEPT, size=2)
    load_keys(scenario, LOADER, SWEPT_LINE, q)
    quiet(scenario, LOADER)
    scenario.write(ring_register(LOADER, CONTEXT), SPARE)
    scenario.read(ring_register(LOADER, CONTEXT))

    # Jobs of the shared context on both rings, others streaming beside them
    for ring in OTHERS:
        scenario.setup_ring(ring, context=180 + ring, size=4)
        scenario.submit(ring, programs.stream_jobs(scenario, 10, q=q))
    for ring in KEY_RINGS:
        scenario.submit(ring, key_jobs(scenario, 12, q))

    # Refused while queued and completing, the unbound context swept meanwhile
    refused(scenario, SHARED)
    scenario.idle(200)
    refused(scenario, SHARED)
    scenario.release(SWEPT)
    refused(scenario, SHARED)
    scenario.wait_release()
    scenario.read(REG_ERROR)
    scenario.read(REG_RELEASE)
    refused(scenario, 0)
    for _ in range(4):
        scenario.idle(300)
        refused(scenario, SHARED)

    # Ring 0 rebound once idle; ring 1 still holds the context, running or not
    scenario.wait(0)
    quiet(scenario, 0)
    scenario.write(ring_register(0, CONTEXT), SPARE)
    scenario.read(ring_register(0, STATUS))
    refused(scenario, SHARED)
    scenario.wait(1)
    quiet(scenario, 1)
    refused(scenario, SHARED)
    scenario.write(ring_register(1, CONTEXT), SPARE)
    scenario.release(SHARED)
    scenario.wait_release()
    scenario.read(REG_ERROR)
    scenario.read(REG_RELEASE)
    for ring in OTHERS:
        scenario.wait(ring)

    # Both released contexts read zeros with a fault on every line
    scenario.setup_ring(0, context=SHARED, size=2)
    scenario.setup_ring(1, context=SWEPT, size=2)
    for ring, line in ((0, SHARED_LINE), (1, SWEPT_LINE)):
        job = scenario.job(LOG2N, [KLOAD(1, line), HLOAD(0, 0, 0), PMUL(2, 0, 1),
                                   HSTORE(1, 1, 0), HSTORE(2, 1, 4 * N)], q=q)
        scenario.place_words(job.buffers[0], scenario.residues(N, q))
        scenario.submit(ring, [job])
    scenario.wait(0)
    scenario.wait(1)
