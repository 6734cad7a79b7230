"""Context release: each refusal reason, then a release that frees the lines."""

from apy_model.block import REG_ERROR, REG_RELEASE, REG_STATUS
from apy_model.isa import HSTORE, KEYLOAD, KLOAD

SEED = 116
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N


def key_job(scenario, program, q):
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def refused(scenario):
    scenario.read(REG_ERROR)
    scenario.write(REG_ERROR, 1)
    scenario.read(REG_ERROR)


def build(scenario):
    q = scenario.prime(LOG2N + 1)

    # Refused while the reset sweep runs, in the first accesses after reset
    scenario.reset()
    scenario.release(5)
    scenario.read(REG_STATUS, 0x1, expect=0x1)
    scenario.wait_reset_sweep()
    refused(scenario)
    scenario.read(REG_RELEASE)

    # Context 1 owns lines 100 to 103
    scenario.setup_ring(0, context=1, size=2)
    scenario.submit(0, [key_job(scenario, [KEYLOAD(100, 0, 0), KLOAD(0, 100),
                                           HSTORE(0, 1, 0)], q)])
    scenario.wait(0)

    # Refused for context 0 and for a context bound to a ring
    scenario.release(0)
    refused(scenario)
    scenario.release(1)
    refused(scenario)
    scenario.read(REG_RELEASE)

    # Rebound to context 2, the ring cannot touch the lines
    scenario.disable_ring(0)
    scenario.setup_ring(0, context=2, size=2)
    scenario.submit(0, [key_job(scenario, [KLOAD(0, 100), HSTORE(0, 1, 0),
                                           KEYLOAD(100, 0, 0)], q)])
    scenario.wait(0)

    # Accepted, and a second command during its sweep is refused
    scenario.release(1)
    scenario.release(3)
    scenario.wait_release()
    scenario.read(REG_RELEASE)
    refused(scenario)

    # Context 2 may now take the lines over
    scenario.submit(0, [key_job(scenario, [KEYLOAD(100, 0, 0), KLOAD(1, 100),
                                           HSTORE(1, 1, 0)], q)])
    scenario.wait(0)
    scenario.release(2)
    refused(scenario)
    scenario.read(REG_STATUS)
