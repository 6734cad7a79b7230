"""Two forward transforms at N = 64 that start together on every core, for the interleaved utilization figure."""

from apy_model.isa import HLOAD, HSTORE, NTT, PADD

SEED = 311
CORES = 8
LANES = 4


def build(scenario):
    n = 64
    jobs = []
    for ring in range(CORES):
        scenario.setup_ring(ring, context=9 + ring, size=2)
        program = [
            HLOAD(0, 0, 0),
            HLOAD(1, 1, 0),
            PADD(2, 0, 1),
            NTT(0),
            NTT(1),
            HSTORE(0, 2, 0),
            HSTORE(1, 2, 4 * n),
            HSTORE(2, 2, 8 * n),
        ]
        job = scenario.job(6, program)
        scenario.place_words(job.buffers[0], scenario.residues(n, job.q))
        scenario.place_words(job.buffers[1], scenario.residues(n, job.q))
        jobs.append(job)
    for ring, job in enumerate(jobs):
        scenario.submit(ring, [job])
    for ring in range(CORES):
        scenario.wait(ring)
