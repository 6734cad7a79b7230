"""SLVERR and DECERR on HSTORE and KEYSTORE write bursts end the job with BUS_ERROR."""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, NTT, PADD

SEED = 412
CORES = 1
LANES = 2

LOG2N = 10
N = 1 << LOG2N
WORDS = 4 * N
LINES = N // 16
SLVERR = 2
DECERR = 3


def beat_error(scenario, address, response):
    scenario.error_range(address, address + 31, response)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(4, context=41, size=3)
    jobs = []

    # HSTORE, SLVERR on its last beat; the next store to that buffer never runs
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0), HSTORE(0, 1, WORDS)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    beat_error(scenario, job.buffers[1] + WORDS - 32, SLVERR)
    jobs.append(job)

    # HSTORE, DECERR on its first beat; the bursts after it still go out
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), PADD(1, 0, 0),
                               HSTORE(1, 1, WORDS)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    beat_error(scenario, job.buffers[1], DECERR)
    jobs.append(job)

    # KEYSTORE of the job's own lines, SLVERR in the middle of its third burst
    job = scenario.job(LOG2N, [KEYLOAD(0, 0, 0), KEYSTORE(0, 1, 0), KEYSTORE(0, 1, WORDS)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    beat_error(scenario, job.buffers[1] + 2 * 512 + 7 * 32, SLVERR)
    jobs.append(job)

    # KEYSTORE of free lines, DECERR on its last beat: zeros, every line a fault
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), KEYSTORE(2000, 1, 0), HSTORE(0, 1, WORDS)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    beat_error(scenario, job.buffers[1] + WORDS - 32, DECERR)
    jobs.append(job)

    # A clean job afterwards
    jobs.append(programs.transform_job(scenario, LOG2N, q=q))
    scenario.submit(4, jobs)
    scenario.wait(4)
