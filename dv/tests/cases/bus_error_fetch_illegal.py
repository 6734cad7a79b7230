"""Load and seed errors outrank an illegal instruction after them."""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, RAW

SEED = 528
CORES = 1
LANES = 2

LOG2N = 10
N = 1 << LOG2N
WORDS = 4 * N
SLVERR = 2
DECERR = 3


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(1, context=10, size=3)

    # Last burst of an HLOAD answers SLVERR, then opcode 0x00
    load = scenario.job(LOG2N, [HLOAD(0, 0, 0), RAW(0x00), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(load.buffers[0], scenario.residues(N, q))
    last = load.buffers[0] + WORDS - 32
    scenario.error_range(last, last + 31, SLVERR)

    # Seeds answer DECERR, and the first instruction is refused
    seed = scenario.job(LOG2N, [RAW(0x00), HLOAD(0, 0, 0), HSTORE(0, 1, 0)], q=q)
    scenario.error_range(seed.descriptor.seed_addr + 480, seed.descriptor.seed_addr + 511, DECERR)

    clean = programs.transform_job(scenario, LOG2N, q=q)
    scenario.submit(1, [load, seed, clean])
    scenario.wait(1)
