"""Design-review case 9: HLOAD, NTT, HSTORE at N = 4,096, a new modulus per job, eight cores."""

from apy_model.isa import HLOAD, HSTORE, NTT

SEED = 272
CORES = 8
LANES = 4

LOG2N = 12
N = 1 << LOG2N


def build(scenario):
    rings = range(8)
    for ring in rings:
        scenario.setup_ring(ring, context=110 + ring, size=2)

    # Two jobs per ring share the ring's tag, because either may finish first
    for ring in rings:
        jobs = []
        for _ in range(2):
            job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)],
                               tag=0x0DD90000 | ring, buffer_bytes=4 * N)
            scenario.place_words(job.buffers[0], scenario.residues(N, job.q))
            jobs.append(job)
        scenario.submit(ring, jobs)
    for ring in rings:
        scenario.wait(ring)
