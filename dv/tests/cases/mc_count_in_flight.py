"""Back-to-back key reads and writes of both cores and the DMA on the same banks."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE, NTT

SEED = 608
CORES = 2
LANES = 2

LOG2N = 8
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

CONTEXTS = (59, 60)
ROUNDS = 12


def job(scenario, ring, q):
    """Reads and writes that alternate on one set of lines, so each bank sees both kinds."""
    own = ring * LINES
    program = [HLOAD(0, 0, 0), HLOAD(1, 0, WORDS), NTT(1)]
    for index in range(ROUNDS):
        program.append(KSTORE(0, own) if index % 3 == 0 else KLOAD(2, own))
        program.append(KEYSTORE(own, 1, (index % 3) * WORDS) if index % 4 == 1
                       else KLOAD(0, (1 - ring) * LINES))
    program += [HSTORE(0, 2, 0), HSTORE(1, 2, WORDS), HSTORE(2, 2, 2 * WORDS)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    for ring in (0, 1):
        scenario.setup_ring(ring, context=CONTEXTS[ring], size=2)
        keys = scenario.job(LOG2N, [KEYLOAD(ring * LINES, 0, 0)], q=q)
        scenario.place_words(keys.buffers[0], scenario.residues(N, q))
        scenario.submit(ring, [keys])
    scenario.wait(0)
    scenario.wait(1)
    for ring in (0, 1):
        scenario.submit(ring, [job(scenario, ring, q)])
    scenario.wait(0)
    scenario.wait(1)
