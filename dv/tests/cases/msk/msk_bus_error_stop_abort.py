"""An abort while a job drains after a load of it has failed."""

from apy_model.block import CQ_TAIL, SQ_HEAD, ring_register
from apy_model.msk import HLOAD, HSTORE, REFRESH

SEED = 797
LANES = 2
LOG2N = 10
BURST_BYTES = 512
FAILING_ANSWER = 40
DRAIN = 1500

# Cycles from the failing burst's AR to the abort, all after its answer
DELAYS = (60, 120, 250, 400, 700)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(0)
    scenario.read_latency(8, 16)
    ring = 0
    for delay in DELAYS:
        scenario.clear_delays()
        scenario.setup_ring(ring, size=3)

        # The earlier store's write responses, the failing load's other share-1
        # bursts and the later store's responses come DRAIN cycles late, so the
        # job still drains when the abort arrives
        program = [HLOAD(2, 2), HSTORE(2, 1), HLOAD(0, 0), HSTORE(2, 2, 4 * n)]
        job = scenario.masked_job(LOG2N, program, q=8380417)
        scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
        scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
        share1 = job.buffers[0] + job.descriptor.share_offset
        scenario.error_range(share1, share1 + 31, 2)
        scenario.answer_read(share1, share1 + BURST_BYTES - 1, FAILING_ANSWER)
        scenario.delay_range(share1, share1 + 4 * n - 1, DRAIN)
        for buffer, offset in ((1, 0), (2, 4 * n)):
            for share in range(2):
                low = job.buffers[buffer] + offset + share * job.descriptor.share_offset
                scenario.delay_range(low, low + 4 * n - 1, DRAIN)

        scenario.mark_read(share1, share1 + 4 * n - 1)
        scenario.submit(ring, [job], fate="abort", partial=True, after_error=True)
        scenario.watch(ring)
        scenario.wait_marked_read()
        scenario.idle(delay)
        scenario.abort(ring)
        scenario.idle(300)
        scenario.arm_watch(ring)
        scenario.wait_idle(ring)
        scenario.read(ring_register(ring, SQ_HEAD), 0xFFFF)
        scenario.read(ring_register(ring, CQ_TAIL), 0xFFFF)

        # The next job takes fresh keys and is exact
        scenario.setup_ring(ring, size=3)
        scenario.submit(ring, [good(scenario)])
        scenario.wait(ring)
        scenario.disable_ring(ring)
