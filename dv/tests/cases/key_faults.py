"""Key reads and writes against foreign and free tags: zeros, dropped writes, fault counts."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 115
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
WORDS = 4 * N


def job_with_input(scenario, program, q):
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=1, size=3)
    scenario.setup_ring(1, context=2, size=3)

    # Context 1 owns lines 0 to 3 and 8 to 11
    owner = job_with_input(scenario, [KEYLOAD(0, 0, 0), HLOAD(0, 0, WORDS), KSTORE(0, 8)], q)
    scenario.submit(0, [owner])
    scenario.wait(0)

    # Context 2 reads and overwrites them, and owns lines 4 to 7
    intruder = [
        job_with_input(scenario, [KLOAD(0, 0), HSTORE(0, 1, 0), KEYLOAD(4, 0, 0),
                                  KSTORE(0, 8)], q),
        job_with_input(scenario, [KLOAD(1, 3), HSTORE(1, 1, 0), KEYSTORE(8, 1, WORDS)], q),
        job_with_input(scenario, [KLOAD(0, 4092), HSTORE(0, 1, 0)], q),
        job_with_input(scenario, [KLOAD(0, 4), KLOAD(1, 3), HSTORE(1, 1, 0)], q),
    ]
    scenario.submit(1, intruder)
    scenario.wait(1)

    # Context 1 still sees its own lines unchanged
    check = job_with_input(scenario, [KLOAD(0, 0), HSTORE(0, 1, 0), KLOAD(1, 8),
                                      HSTORE(1, 1, WORDS), KEYSTORE(0, 2, 0)], q)
    scenario.submit(0, [check])
    scenario.wait(0)
