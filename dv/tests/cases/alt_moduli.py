"""Back-to-back jobs on one core that alternate between two moduli."""

from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PMUL

SEED = 107
CORES = 1
LANES = 2


def build(scenario):
    log2n = 8
    n = 1 << log2n
    moduli = [scenario.prime(log2n + 1, 20, 31), scenario.prime(log2n + 1, 12, 20)]
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, 4 * n),
        NTT(0),
        NTT(1),
        PMUL(2, 0, 1),
        HSTORE(0, 1, 0),
        INTT(2),
        HSTORE(2, 1, 4 * n),
    ]
    scenario.setup_ring(0, context=4, size=3)
    jobs = []
    for index in range(6):
        q = moduli[index % 2]
        job = scenario.job(log2n, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(2 * n, q))
        jobs.append(job)
    scenario.submit(0, jobs)
    scenario.wait(0)
