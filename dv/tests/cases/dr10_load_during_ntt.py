"""Design-review case 10: HLOAD into s1 during NTT s0 on one core while the other cores load, then the same loads with no transform."""

from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PADD

SEED = 291
CORES = 8
LANES = 4

# Cycles between the transform job's doorbell and the others', so that their
# loads start once its NTT runs
LOAD_DELAY = 2000


def load_job(scenario, log2n):
    """Two loads and a sum that shows both arrived."""
    n = 1 << log2n
    job = scenario.job(log2n, [HLOAD(0, 0, 0), HLOAD(1, 0, 4 * n), PADD(2, 0, 1),
                               HSTORE(2, 1, 0)])
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, job.q))
    return job


def build(scenario):
    for ring in range(CORES):
        scenario.setup_ring(ring, context=100 + ring, size=2)

    # Phase one: the load into s1 issues right behind NTT s0, and INTT s0
    # keeps the lanes busy until well after the other cores' loads end
    transform = scenario.job(12, [HLOAD(0, 0, 0), NTT(0), HLOAD(1, 1, 0), INTT(0),
                                  HSTORE(0, 2, 0), HSTORE(1, 2, 16384)], scale_r_power=1)
    scenario.place_words(transform.buffers[0], scenario.residues(4096, transform.q))
    scenario.place_words(transform.buffers[1], scenario.residues(4096, transform.q))
    scenario.submit(0, [transform])
    scenario.idle(LOAD_DELAY)
    for ring in range(1, CORES):
        scenario.submit(ring, [load_job(scenario, 11)])
    for ring in range(CORES):
        scenario.wait(ring)

    # Phase two: the same loads, and the load into s1 alone
    alone = scenario.job(12, [HLOAD(1, 1, 0), HSTORE(1, 2, 16384)])
    scenario.place_words(alone.buffers[1], scenario.residues(4096, alone.q))
    scenario.submit(0, [alone])
    for ring in range(1, CORES):
        scenario.submit(ring, [load_job(scenario, 11)])
    for ring in range(CORES):
        scenario.wait(ring)
