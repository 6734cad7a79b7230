"""Sixty-four limbs: LINCOMB E = 64 with two operands and KSIP E = 64 with one digit, N = 64."""

SEED = 511


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(64, 20, 31)
    scenario.submit(0, [scenario.lincomb(64, moduli, operands=2),
                        scenario.ksip(64, moduli, 1)])
    scenario.wait(0)
