"""A load failing in the last burst of share 0 beside a later store or load."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 793
LANES = 2
LOG2N = 10
BURST_BYTES = 512
READ_LATENCY = 12

# Later instruction, failing beat of the last burst of share 0 and the cycles from its AR to its answer
CASES = (
    ("store", 0, 12),
    ("store", 15, 12),
    ("store", 0, 60),
    ("store", 15, 200),
    ("load", 0, 12),
    ("load", 15, 40),
    ("load", 0, 200),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.read_latency(READ_LATENCY, READ_LATENCY)
    scenario.setup_ring(0, size=4)
    for kind, beat, answer in CASES:
        later = [HSTORE(2, 1)] if kind == "store" else [HLOAD(1, 1), PADD(1, 1, 2),
                                                          HSTORE(1, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, [HLOAD(2, 2), HLOAD(0, 0)] + later, q=8380417)
        for buffer in (2, 0, 1):
            scenario.place_secret(job, buffer, 0, scenario.residues(n, job.q))
        last = job.buffers[0] + 4 * n - BURST_BYTES
        scenario.error_range(last + 32 * beat, last + 32 * beat + 31, 3)
        scenario.answer_read(last, last + BURST_BYTES - 1, answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
