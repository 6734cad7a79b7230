"""One KSIP job at N = 64 with three digits over four limbs."""

SEED = 503


def build(scenario):
    scenario.setup_ring(0, size=2)
    scenario.submit(0, [scenario.ksip(64, scenario.moduli(4), 3)])
    scenario.wait(0)
