"""Design-review case 1: a slot left by one tenant is never readable by the next job."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, KSTORE, NTT, PADD

SEED = 112
CORES = 1
LANES = 2

LOG2N = 8
N = 1 << LOG2N
WORDS = 4 * N


def tenant_jobs(scenario, q):
    programs = [
        [HSTORE(0, 1, 0)],
        [HLOAD(1, 0, 0), HSTORE(1, 1, 0), HSTORE(0, 1, WORDS)],
        [PADD(2, 1, 0), HSTORE(2, 1, 0)],
        [KSTORE(2, 200)],
        [NTT(0), HSTORE(0, 1, 0)],
    ]
    jobs = []
    for program in programs:
        job = scenario.job(LOG2N, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(N, q))
        jobs.append(job)
    return jobs


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=1, size=2)
    scenario.setup_ring(1, context=2, size=3)

    # Job A of context 1 leaves its key in every slot
    owner = scenario.job(LOG2N, [KEYLOAD(0, 0, 0), KLOAD(0, 0), KLOAD(1, 0), KLOAD(2, 0)], q=q)
    scenario.place_words(owner.buffers[0], scenario.residues(N, q))
    scenario.submit(0, [owner])
    scenario.wait(0)

    # Jobs of context 2 on the same core must stop before reading those slots
    scenario.submit(1, tenant_jobs(scenario, q))
    scenario.wait(1)

    # The same right after reset, with the key still in the scratchpad
    scenario.reset()
    scenario.wait_reset_sweep()
    scenario.setup_ring(1, context=2, size=3)
    scenario.submit(1, tenant_jobs(scenario, q))
    scenario.wait(1)

    # Reset also cleared the key memory
    scenario.setup_ring(0, context=1, size=2)
    reader = scenario.job(LOG2N, [KLOAD(0, 0), HSTORE(0, 1, 0)], q=q)
    scenario.submit(0, [reader])
    scenario.wait(0)
