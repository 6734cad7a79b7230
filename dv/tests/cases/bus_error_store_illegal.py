"""A store's write error outranks a later illegal instruction: BUS_ERROR with the store's index."""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, RAW

SEED = 527
CORES = 1
LANES = 2

LOG2N = 10
N = 1 << LOG2N
WORDS = 4 * N
SLVERR = 2


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=9, size=3)

    # Opcode 0x00 is refused long before the store's last write response
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), RAW(0x00)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    last = job.buffers[1] + WORDS - 32
    scenario.error_range(last, last + 31, SLVERR)

    clean = programs.transform_job(scenario, LOG2N, q=q)
    scenario.submit(0, [job, clean])
    scenario.wait(0)
