"""Writes of one context to another's lines while the owner reads them: dropped, owner intact."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 611
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

OWNER = 75
INTRUDER = 76


def owner_job(scenario, q):
    program = [KLOAD(0, 0), KLOAD(1, LINES), KEYSTORE(0, 1, 0), KLOAD(2, LINES // 2),
               KEYSTORE(LINES, 1, WORDS), KLOAD(0, 0), HSTORE(0, 2, 0), HSTORE(1, 2, WORDS),
               HSTORE(2, 2, 2 * WORDS)]
    return scenario.job(LOG2N, program, q=q)


def intruder_job(scenario, q):
    """Slot and host writes over the owner's lines, and over lines of its own."""
    program = [HLOAD(0, 0, 0), KSTORE(0, 0), KEYLOAD(LINES, 0, WORDS), KSTORE(0, LINES // 2),
               KEYLOAD(3 * LINES, 0, WORDS), KSTORE(0, 2 * LINES - 1), KLOAD(1, 3 * LINES),
               HSTORE(1, 1, 0)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=OWNER, size=3)
    scenario.setup_ring(1, context=INTRUDER, size=3)
    keys = scenario.job(LOG2N, [KEYLOAD(0, 0, 0), KEYLOAD(LINES, 0, WORDS)], q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(2 * N, q))
    scenario.submit(0, [keys])
    scenario.wait(0)
    for delay in (0, 200, 600):
        scenario.submit(0, [owner_job(scenario, q)])
        scenario.idle(delay)
        scenario.submit(1, [intruder_job(scenario, q)])
        scenario.wait(0)
        scenario.wait(1)
