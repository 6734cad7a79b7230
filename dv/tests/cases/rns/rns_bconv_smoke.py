"""One BCONV job at N = 64 from four source limbs to eight targets."""

SEED = 502


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(12)
    scenario.submit(0, [scenario.bconv(64, moduli[:4], moduli[4:])])
    scenario.wait(0)
