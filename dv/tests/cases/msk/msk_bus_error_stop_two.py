"""A store and a later load of one job both fail, the load's error coming back first or second."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 795
LANES = 2
LOG2N = 10
BURST_BYTES = 512

# Cycles from the store's failing last beat to its answer and from the load's
# failing AR to its answer. The store fails in burst 0 of share 0 and the load
# in its first beat, so in the first cases the load's error comes back first.
CASES = (
    (300, 20),
    (200, 40),
    (400, 60),
    (600, 30),
    (30, 300),
    (60, 500),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.read_latency(8, 16)
    scenario.setup_ring(0, size=4)
    for store_answer, load_answer in CASES:
        # The load of s1 and the load of s2 wait for neither failing
        # transfer; the store of s1 waits for the failing load
        program = [HLOAD(0, 0, 0), HSTORE(0, 1), HLOAD(1, 2), HLOAD(2, 0, 4 * n), PADD(1, 1, 2),
                   HSTORE(1, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        for offset in (0, 4 * n):
            scenario.place_secret(job, 0, offset, scenario.residues(n, job.q))
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        store = job.buffers[1]
        scenario.error_range(store, store + 31, 2)
        scenario.delay_range(store, store + 31, store_answer)
        load = job.buffers[2]
        scenario.error_range(load, load + 31, 3)
        scenario.answer_read(load, load + 31, load_answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
