"""A descriptor read that fails is dropped while the ring engine chooses the ring's next read."""

from apy_model.block import REG_IRQ_STATUS, RINGS
from apy_model.isa import HLOAD

SEED = 171
CORES = 1
LANES = 2

LOG2N = 6
RING = 2
SIZE = 4
ROUNDS = 24


def build(scenario):
    # Two layers at N = 64 make the descriptor invalid, so each fetched job
    # completes at once and the ring engine keeps choosing reads
    q = scenario.prime(LOG2N + 1)
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0)], q=q, tag=0x0C4D0002, layers=2)
    for round_number in range(ROUNDS):
        scenario.memory_profile(round_number % 2)
        scenario.setup_ring(RING, context=9, size=SIZE)
        failing = round_number % 6
        entry = scenario.queue_base[RING] + 64 * failing
        scenario.error_range(entry, entry + 63, 2 + round_number % 2)
        scenario.submit(RING, [job] * (1 << SIZE))
        scenario.wait(RING)
        scenario.write(REG_IRQ_STATUS, 1 << RING | 1 << (RINGS + RING))
        scenario.disable_ring(RING)
