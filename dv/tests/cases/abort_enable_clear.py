"""A clear of ENABLE while a ring is aborting is ignored until the abort ends."""

from apy_model.block import CONTROL, RING_ABORTING, RING_ENABLED, STATUS, ring_register
from apy_model.isa import HLOAD, INTT, NTT

SEED = 318
CORES = 1
LANES = 2

RING = 0
CURRENT_RING_MASK = 0x0F


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.setup_ring(RING, context=77, size=2)

    # A long job that writes nothing, so the abort may cut it anywhere
    program = [HLOAD(0, 0, 0)] + [NTT(0), INTT(0)] * 3
    job = scenario.job(10, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(1024, q))
    scenario.submit(RING, [job], fate="abort")
    scenario.poll_core(0, 0x1 | RING << 1, CURRENT_RING_MASK)

    scenario.abort(RING)
    scenario.comment("clear ENABLE while the abort drains: ignored")
    scenario.write(ring_register(RING, CONTROL), 0x0)
    scenario.read(ring_register(RING, STATUS), RING_ENABLED | RING_ABORTING, RING_ENABLED | RING_ABORTING)
    scenario.wait(RING)
