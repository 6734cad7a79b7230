"""A job of the same job slot as one that failed in a load, fetched while a long job's loads run."""

from apy_model import msk_programs
from apy_model.msk import HLOAD, HSTORE, PADD

SEED = 821
LANES = 2
LOG2N = 12

# Cycles from the AR of the long job's last read burst to the doorbell of the job behind it
DELAYS = tuple(range(200, 304, 8))

# Cycles from each AR of the long job's loads to its first beat
LOAD_ANSWER = 120


def failing_job(scenario):
    """An HLOAD whose first share-0 beat comes back SLVERR; the store waits for it and never issues."""
    job = scenario.masked_job(8, [HLOAD(0, 0), HSTORE(0, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    scenario.error_range(job.buffers[0], job.buffers[0] + 31, 2)
    scenario.answer_read(job.buffers[0], job.buffers[0] + 511, 30)
    return job


def long_job(scenario):
    """Two-share loads at N = 4,096 on slow memory, a sum and its store, and two more loads last."""
    n = 1 << LOG2N
    words = 4 * n
    program = [HLOAD(0, 0, 0), HLOAD(1, 1, 0), PADD(2, 0, 1), HSTORE(2, 2, 0),
               HLOAD(0, 0, words), HLOAD(1, 1, words)]
    job = scenario.masked_job(LOG2N, program, q=8380417)
    for buffer in range(2):
        for offset in (0, words):
            scenario.place_secret(job, buffer, offset, scenario.residues(n, job.q))
        scenario.answer_read(job.buffers[buffer], job.buffers[buffer] + 32 * n - 1, LOAD_ANSWER)
    return job


def last_burst(job):
    """The last read burst of the long job, in share 1 of its last load."""
    high = job.buffers[1] + 8 * job.n + job.descriptor.share_offset - 1
    return high - 511, high


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=6)
    scenario.reseed_interval(4)

    # The core numbers jobs 0 and 1 in turn from reset, so the failing job
    # and the job after the long one share a job slot, 0 in even rounds and
    # 1 in odd ones
    for delay in DELAYS:
        failing = failing_job(scenario)
        long = long_job(scenario)
        scenario.mark_read(*last_burst(long))
        scenario.submit(0, [failing, long])
        scenario.wait_marked_read()
        scenario.idle(delay)
        scenario.submit(0, [msk_programs.transform_job(scenario, 8, q=8380417)])
        scenario.wait(0)
