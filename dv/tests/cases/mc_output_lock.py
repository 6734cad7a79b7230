"""Two cores write key lines of the same banks at once, then read them back whole."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 604
CORES = 2
LANES = 2

LOG2N = 11
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

CONTEXTS = (51, 52)


def writer_job(scenario, ring, q):
    """Slot and host writes to every bank, interleaved line by line with the other core's."""
    own = ring * 2 * LINES
    program = [
        HLOAD(0, 0, 0),
        KSTORE(0, own),
        KEYLOAD(own + LINES, 0, WORDS),
        KSTORE(0, own + LINES // 2),
        KLOAD(1, own),
        KLOAD(2, own + LINES),
        HSTORE(1, 1, 0),
        HSTORE(2, 1, WORDS),
        KEYSTORE(own + LINES // 2, 1, 2 * WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    for ring in (0, 1):
        scenario.setup_ring(ring, context=CONTEXTS[ring], size=2)
    for _ in range(2):
        for ring in (0, 1):
            scenario.submit(ring, [writer_job(scenario, ring, q)])
        scenario.wait(0)
        scenario.wait(1)
