"""A store that fails while a later load or store has been taken or waits to issue."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 782
LANES = 2
LOG2N = 10
BURST_BYTES = 512

# Later instruction, failing burst of share 0 and the cycles from its last beat to its answer
CASES = (
    ("load", 0, 30),
    ("load", 0, 120),
    ("load", 6, 60),
    ("store", 0, 60),
    ("store", 7, 200),
    ("store", 7, 320),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    for kind, burst, delay in CASES:
        # The store of s0 starts while s1 still loads from the same buffer;
        # a later store of s1 waits for that load, a later load of s2 does not
        follow = HLOAD(2, 2) if kind == "load" else HSTORE(1, 2)
        program = [HLOAD(0, 0, 0), HLOAD(1, 0, 4 * n), HSTORE(0, 1), follow, PADD(2, 1, 1),
                   HSTORE(2, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        for offset in (0, 4 * n):
            scenario.place_secret(job, 0, offset, scenario.residues(n, job.q))
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        failing = job.buffers[1] + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        scenario.delay_range(failing, failing + 31, delay)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
