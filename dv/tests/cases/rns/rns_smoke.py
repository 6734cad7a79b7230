"""One LINCOMB job at N = 64 with two operands over three limbs."""

SEED = 501
MACS = 16


def build(scenario):
    scenario.setup_ring(0, size=2)
    job = scenario.lincomb(64, scenario.moduli(3), operands=2)
    scenario.submit(0, [job])
    scenario.wait(0)
