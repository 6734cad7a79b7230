"""SLVERR and DECERR on a buffer, seed and program read end the job with BUS_ERROR."""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PADD

SEED = 120
CORES = 1
LANES = 2

LOG2N = 8
N = 1 << LOG2N
WORDS = 4 * N


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=22, size=3)

    # Last beat of buffer 0 answers SLVERR
    hload = scenario.job(LOG2N, [HLOAD(1, 1, 0), HLOAD(0, 0, 0), HSTORE(0, 2, 0),
                                 HSTORE(1, 2, WORDS)], q=q)
    scenario.place_words(hload.buffers[0], scenario.residues(N, q))
    scenario.place_words(hload.buffers[1], scenario.residues(N, q))
    last = hload.buffers[0] + WORDS - 32
    scenario.error_range(last, last + 31, 2)

    # Seed table answers DECERR
    seed = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(seed.buffers[0], scenario.residues(N, q))
    scenario.error_range(seed.descriptor.seed_addr + 256, seed.descriptor.seed_addr + 287, 3)

    # Second program beat answers SLVERR
    program = [HLOAD(0, 0, 0), NTT(0), INTT(0), PADD(1, 0, 0), HSTORE(1, 1, 0)]
    fetch = scenario.job(LOG2N, program, q=q)
    scenario.place_words(fetch.buffers[0], scenario.residues(N, q))
    second_beat = fetch.descriptor.prog_addr + 32
    scenario.error_range(second_beat, second_beat + 31, 2)

    # A clean job afterwards
    clean = programs.transform_job(scenario, LOG2N, q=q)
    scenario.submit(0, [hload, seed, fetch, clean])
    scenario.wait(0)
