"""A load failing in share 1 beside a later load, at a fixed read latency with entropy always offered."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 791
LANES = 2
LOG2N = 10
BURST_BYTES = 512
READ_LATENCY = 12

# Failing beat of the first read burst of share 1 and the cycles from its AR to its answer
CASES = (
    (0, 29),
    (15, 29),
    (0, 28),
    (0, 30),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.read_latency(READ_LATENCY, READ_LATENCY)
    scenario.entropy_offer(100)
    scenario.setup_ring(0, size=4)
    for beat, answer in CASES:
        # The store waits for the later load, so it never issues
        program = [HLOAD(2, 2), HLOAD(0, 0), HLOAD(1, 1), PADD(1, 1, 2), HSTORE(1, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        for buffer in (2, 0, 1):
            scenario.place_secret(job, buffer, 0, scenario.residues(n, job.q))
        burst = job.buffers[0] + job.descriptor.share_offset
        failing = burst + 32 * beat
        scenario.error_range(failing, failing + 31, 2)
        scenario.answer_read(burst, burst + BURST_BYTES - 1, answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
