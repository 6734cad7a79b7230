"""Design-review case 4: transforms and BASEMUL at N = 64 on 4 lanes."""

from apy_model import programs

SEED = 224
CORES = 1
LANES = 4


def build(scenario):
    scenario.setup_ring(2, context=54, size=3)
    cases = [programs.basemul_job(scenario, 6) for _ in range(3)]
    jobs = [programs.mixed_job(scenario, 6)] + [job for job, _, _ in cases]
    jobs += [programs.pair_job(scenario, 6, pair) for pair in ("basemul_ntt", "ntt_basemul")]
    scenario.submit(2, jobs)
    scenario.wait(2)
    programs.check_products(scenario, cases)
