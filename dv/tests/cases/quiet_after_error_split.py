"""An HLOAD already in the DMA's splitter when the load ahead of it fails issues no burst after the error."""

from apy_model.isa import HLOAD

SEED = 535
CORES = 1
LANES = 2

LOG2N = 8
N = 1 << LOG2N
WORDS = 4 * N


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=23, size=3)
    start = scenario.next_free

    # Both loads wait for landing credits, so the second one enters the
    # splitter while the first one's last burst is still answered
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), HLOAD(1, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    scenario.place_words(job.buffers[1], scenario.random_words(N))
    last = job.buffers[0] + WORDS - 32
    scenario.error_range(last, last + 31, 2)

    scenario.delay_range(start, scenario.next_free - 1, 60)
    scenario.submit(0, [job], error_first=True)
    scenario.wait(0)
