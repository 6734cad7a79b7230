"""A program burst that fails while the loads and store of the beat before it run."""

from apy_model.msk import HLOAD, HSTORE, NTT, PADD, REFRESH

SEED = 784
LANES = 2
LOG2N = 10

# Cycles from the AR of the failing program beat to its answer
DELAYS = (20, 120, 250, 400, 600)


def public(scenario):
    """A later job that takes no masks, because the failing job may or may not have started."""
    job = scenario.masked_job(8, [HLOAD(0, 0), NTT(0), HSTORE(0, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    for delay in DELAYS:
        program = [HLOAD(0, 0), HLOAD(1, 1), PADD(2, 0, 1), HSTORE(2, 2),
                   NTT(2), HSTORE(2, 2, 4 * n)]
        # The program's second beat opens a 4 KiB page, so it is a burst of its own
        page = scenario.allocate(8192, align=4096)
        job = scenario.masked_job(LOG2N, program, q=8380417, prog_addr=page + 4096 - 32)
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 1, 0, scenario.residues(n, job.q))
        failing = job.descriptor.prog_addr + 32
        scenario.error_range(failing, failing + 31, 2 + delay % 2)
        scenario.delay_range(failing, failing + 31, delay)
        scenario.submit(0, [job])
        scenario.wait(0)
        scenario.submit(0, [public(scenario)])
        scenario.wait(0)

    # Masks again once a reset has made the keys known
    scenario.reset()
    scenario.setup_ring(0, size=2)
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    scenario.submit(0, [job])
    scenario.wait(0)
