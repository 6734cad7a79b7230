"""A store already queued when the load ahead of it fails in share 0 writes nothing."""

from apy_model.msk import HLOAD, HSTORE

SEED = 761
LANES = 2


def build(scenario):
    n = 256
    scenario.setup_ring(0, size=3)

    # The failing load's reads are answered late, so the store has issued
    # behind it by the time its first beat comes back SLVERR
    job = scenario.masked_job(8, [HLOAD(1, 1), HLOAD(0, 0), HSTORE(1, 2)], q=8380417)
    scenario.place_secret(job, 1, 0, scenario.residues(n, job.q))
    scenario.error_range(job.buffers[0], job.buffers[0] + 31, 2)
    scenario.delay_range(job.buffers[0], job.buffers[0] + 4 * n - 1, 120)
    scenario.submit(0, [job])
    scenario.wait(0)
