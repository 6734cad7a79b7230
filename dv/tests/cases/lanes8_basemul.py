"""Incomplete transforms and BASEMUL on 8 lanes, Kyber's q = 3329 at N = 256 and random q."""

from apy_model import programs

SEED = 218
CORES = 1
LANES = 8


def build(scenario):
    scenario.setup_ring(1, context=48, size=2)
    cases = [programs.basemul_job(scenario, 8, q=programs.KYBER_Q, psi=programs.KYBER_ROOT),
             programs.basemul_job(scenario, 6),
             programs.basemul_job(scenario, 10)]
    scenario.submit(1, [job for job, _, _ in cases])
    scenario.wait(1)
    programs.check_products(scenario, cases)
