"""KLOADs of both cores while their scratchpads are busy, so key responses wait at the cores."""

from apy_model.isa import HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD, NTT

SEED = 607
CORES = 2
LANES = 2

LOG2N = 11
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

CONTEXTS = (57, 58)


def key_job(scenario, ring, q):
    job = scenario.job(LOG2N, [KEYLOAD(ring * LINES, 0, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def busy_job(scenario, ring, q):
    """Two streams of transforms, a KLOAD beside each and a KEYSTORE through the DMA."""
    own = ring * LINES
    other = (1 - ring) * LINES
    program = [
        HLOAD(1, 0, 0),
        HLOAD(2, 0, WORDS),
        NTT(1),
        NTT(2),
        KLOAD(0, own),
        INTT(1),
        KLOAD(0, other),
        INTT(2),
        KLOAD(0, own),
        KEYSTORE(own, 1, 0),
        HSTORE(0, 1, WORDS),
        HSTORE(1, 1, 2 * WORDS),
        HSTORE(2, 1, 3 * WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q, scale_r_power=1)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    for ring in (0, 1):
        scenario.setup_ring(ring, context=CONTEXTS[ring], size=2)
        scenario.submit(ring, [key_job(scenario, ring, q)])
    scenario.wait(0)
    scenario.wait(1)
    for ring in (0, 1):
        scenario.submit(ring, [busy_job(scenario, ring, q)])
    scenario.wait(0)
    scenario.wait(1)
