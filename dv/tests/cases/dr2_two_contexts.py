"""Design-review case 2 on two cores: concurrent KEYLOADs of two contexts."""

from apy_model.isa import HSTORE, KEYLOAD, KEYSTORE, KLOAD

SEED = 114
CORES = 2
LANES = 2

LOG2N = 9
N = 1 << LOG2N


def build(scenario):
    q = scenario.prime(LOG2N + 1, 24, 31)
    scenario.setup_ring(0, context=10, size=2)
    scenario.setup_ring(1, context=11, size=2)
    for ring, line in ((0, 0), (1, 32)):
        program = [KEYLOAD(line, 0, 0), KLOAD(0, line), HSTORE(0, 1, 0), KEYSTORE(line, 2, 0)]
        job = scenario.job(LOG2N, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(N, q))
        scenario.submit(ring, [job])
    scenario.wait(0)
    scenario.wait(1)
