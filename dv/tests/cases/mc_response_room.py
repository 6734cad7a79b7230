"""Key reads into a core whose scratchpad is busy with transforms, beside another core's key writes."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, KSTORE, NTT

SEED = 605
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

READER = 55
WRITER = 56


def reader_job(scenario, q):
    """Two transforms keep the scratchpad busy while KLOAD responses pile up at the core."""
    program = [
        HLOAD(1, 0, 0),
        HLOAD(2, 0, WORDS),
        NTT(1),
        KLOAD(0, 0),
        NTT(2),
        KLOAD(0, LINES),
        NTT(1),
        KLOAD(0, 0),
        HSTORE(0, 1, 0),
        HSTORE(1, 1, WORDS),
        HSTORE(2, 1, 2 * WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def writer_job(scenario, q):
    """Key writes to the reader's banks, each answered by an acknowledgement."""
    base = 2 * LINES
    program = [HLOAD(0, 0, 0)] + [KSTORE(0, base + (k % 4) * LINES) for k in range(8)]
    program += [KLOAD(1, base + LINES), HSTORE(1, 1, 0)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=READER, size=2)
    scenario.setup_ring(1, context=WRITER, size=2)
    keys = scenario.job(LOG2N, [KEYLOAD(0, 0, 0), KEYLOAD(LINES, 0, WORDS)], q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(2 * N, q))
    scenario.submit(0, [keys])
    scenario.wait(0)
    scenario.submit(0, [reader_job(scenario, q)])
    scenario.submit(1, [writer_job(scenario, q)])
    scenario.wait(0)
    scenario.wait(1)
