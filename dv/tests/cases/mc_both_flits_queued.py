"""Key-line packets from the DMA and both cores into the same banks under interleaved read data."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, KSTORE

# Seed 606 picks the host-memory profile with long, varied latencies, so the
# DMA assembles lines from beats of several bursts at once
SEED = 606
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

CONTEXTS = (53, 54)


def job(scenario, ring, q):
    own = ring * 2 * LINES
    program = [
        KEYLOAD(own, 0, 0),
        HLOAD(0, 0, WORDS),
        KSTORE(0, own + LINES),
        KEYLOAD(own + LINES // 2, 0, 2 * WORDS),
        KLOAD(1, own),
        KLOAD(2, own + LINES),
        HSTORE(1, 1, 0),
        HSTORE(2, 1, WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    for ring in (0, 1):
        scenario.setup_ring(ring, context=CONTEXTS[ring], size=2)
        scenario.submit(ring, [job(scenario, ring, q)])
    scenario.wait(0)
    scenario.wait(1)
