"""Incomplete transforms and BASEMUL at N = 4,096 on two lanes."""

from apy_model import programs

SEED = 230
CORES = 1
LANES = 2


def build(scenario):
    scenario.setup_ring(0, context=60, size=1)
    cases = [programs.basemul_job(scenario, 12)]
    scenario.submit(0, [cases[0][0]])
    scenario.wait(0)
    programs.check_products(scenario, cases)
