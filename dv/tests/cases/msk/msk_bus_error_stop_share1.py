"""A load that fails in share 1 while a later load or store has already been taken."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 781
LANES = 2
LOG2N = 10
BURST_BYTES = 512

# Later instructions, failing burst of share 1 and the cycles to its answer
CASES = (
    ("load", 0, 40),
    ("load", 7, 40),
    ("load", 7, 160),
    ("store", 0, 20),
    ("store", 0, 90),
    ("store", 3, 60),
    ("store", 7, 30),
)


def later(kind, n):
    if kind == "load":
        return [HLOAD(1, 1), PADD(1, 1, 2), HSTORE(1, 1, 4 * n)]
    return [HSTORE(2, 1), HLOAD(1, 1, 4 * n)]


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    for kind, burst, delay in CASES:
        # s2 first, so that a store of it can run beside the failing load;
        # the last two instructions wait for that load
        program = [HLOAD(2, 2), HLOAD(0, 0)] + later(kind, n) + [PADD(2, 0, 2),
                                                                 HSTORE(2, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 1, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 1, 4 * n, scenario.residues(n, job.q))
        failing = job.buffers[0] + job.descriptor.share_offset + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        scenario.delay_range(failing, failing + 31, delay)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
