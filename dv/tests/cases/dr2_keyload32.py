"""Design-review case 2: KEYLOAD of 32 lines in several bursts, then KLOAD and compare."""

from apy_model.isa import HSTORE, KEYLOAD, KEYSTORE, KLOAD

SEED = 113
CORES = 1
LANES = 2

LOG2N = 9
N = 1 << LOG2N


def key_job(scenario, line, skew, q):
    program = [KEYLOAD(line, 0, 0), KLOAD(0, line), HSTORE(0, 1, 0), KEYSTORE(line, 2, 0)]
    job = scenario.job(LOG2N, program, q=q, buffer_skew=skew)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1, 28, 31)
    scenario.setup_ring(0, context=9, size=2)
    jobs = [key_job(scenario, 0, 0, q),
            key_job(scenario, 16, 0xE40, q),
            key_job(scenario, 4064, 0x1C0, q)]
    scenario.submit(0, jobs)
    scenario.wait(0)
