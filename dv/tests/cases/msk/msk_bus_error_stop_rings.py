"""A job failing in a load while another ring's job is fetched behind it and then runs."""

from apy_model import msk_programs
from apy_model.msk import HLOAD, HSTORE, REFRESH

SEED = 796
LANES = 2
LOG2N = 10
BURST_BYTES = 512

# Failing share and burst of the load, the cycles from its AR to its answer,
# and the cycles from the job's first data read to the other ring's doorbell
CASES = (
    (1, 0, 40, 0),
    (1, 0, 200, 30),
    (1, 3, 120, 100),
    (0, 0, 30, 0),
    (0, 7, 300, 150),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(1)
    scenario.read_latency(8, 30)
    scenario.setup_ring(0, size=4)
    scenario.setup_ring(5, size=3)
    for share, burst, answer, ring_after in CASES:
        # Neither job takes masks, so their order leaves every output fixed
        job = scenario.masked_job(LOG2N, [HLOAD(2, 2), HLOAD(0, 0), HSTORE(2, 1)], q=8380417)
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        failing = job.buffers[0] + share * job.descriptor.share_offset + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        scenario.answer_read(failing, failing + 31, answer)
        other = msk_programs.transform_job(scenario, LOG2N, q=8380417)

        scenario.mark_read(job.buffers[2], job.buffers[2] + 4 * n - 1)
        scenario.submit(0, [job])
        scenario.wait_marked_read()
        scenario.idle(ring_after)
        scenario.submit(5, [other])
        scenario.wait(0)
        scenario.wait(5)
        scenario.submit(0, [good(scenario)])
        scenario.wait(0)
