"""A load failing in burst 3 or 7 of share 1, answered late, beside a later store or load."""

from apy_model.msk import HLOAD, HSTORE, PADD, REFRESH

SEED = 792
LANES = 2
LOG2N = 10
BURST_BYTES = 512
READ_LATENCY = 12

# Later instruction, failing burst of share 1 and the cycles from its AR to its answer
CASES = tuple((kind, burst, answer) for kind in ("store", "load") for burst in (3, 7)
              for answer in (30, 75, 120, 160))


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.read_latency(READ_LATENCY, READ_LATENCY)
    scenario.entropy_offer(100)
    scenario.setup_ring(0, size=6)
    for kind, burst, answer in CASES:
        later = [HSTORE(2, 1)] if kind == "store" else [HLOAD(1, 1), PADD(1, 1, 2),
                                                          HSTORE(1, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, [HLOAD(2, 2), HLOAD(0, 0)] + later, q=8380417)
        for buffer in (2, 0, 1):
            scenario.place_secret(job, buffer, 0, scenario.residues(n, job.q))
        failing = job.buffers[0] + job.descriptor.share_offset + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        scenario.answer_read(failing, failing + BURST_BYTES - 1, answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
