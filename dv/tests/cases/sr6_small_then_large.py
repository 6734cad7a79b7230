"""Second-review case 6: an N = 64 job, then an N = 4,096 job on a new modulus, on one core."""

from apy_model.isa import HLOAD, HSTORE, INTT, NTT

SEED = 273
CORES = 1
LANES = 4


def build(scenario):
    scenario.setup_ring(0, context=120, size=2)
    small = scenario.job(6, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)])
    scenario.place_words(small.buffers[0], scenario.residues(64, small.q))
    large = scenario.job(12, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0), INTT(0),
                              HSTORE(0, 1, 16384)], scale_r_power=1)
    scenario.place_words(large.buffers[0], scenario.residues(4096, large.q))
    scenario.submit(0, [small, large])
    scenario.wait(0)
