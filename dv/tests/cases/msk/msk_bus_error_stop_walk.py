"""A second load walks while the first load's beats come back with an error."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 783
LANES = 2
LOG2N = 11
BURST_BYTES = 512

# Shares of the failing load, its failing burst of share 0 and the cycles to its answer.
# A share fills the 16 read bursts in flight, so the second load's reads
# issue as the first load's bursts are answered.
CASES = (
    (1, 0, 8),
    (1, 4, 20),
    (1, 4, 100),
    (1, 12, 40),
    (2, 12, 30),
    (2, 15, 80),
    (2, 0, 8),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    for shares, burst, delay in CASES:
        program = [HLOAD(0, 0, shares=shares), HLOAD(1, 1), HLOAD(2, 2), PADD(1, 1, 2),
                   HSTORE(1, 2, 4 * n), HSTORE(0, 1, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 1, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        failing = job.buffers[0] + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        scenario.delay_range(failing, failing + 31, delay)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
