"""A load failing in share 1 beside a later store, at a fixed read latency with entropy always offered."""

from apy_model.msk import HLOAD, HSTORE, REFRESH

SEED = 790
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
        program = [HLOAD(2, 2), HLOAD(0, 0), HSTORE(2, 1)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        burst = job.buffers[0] + job.descriptor.share_offset
        failing = burst + 32 * beat
        scenario.error_range(failing, failing + 31, 2)
        scenario.answer_read(burst, burst + BURST_BYTES - 1, answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
