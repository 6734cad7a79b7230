"""N = 65,536 at small sizes: BCONV S = 2 to T = 1, and LINCOMB with one operand over one limb."""

SEED = 510
N = 65536


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(3)
    scenario.submit(0, [scenario.bconv(N, moduli[:2], moduli[2:]),
                        scenario.lincomb(N, moduli[:1], operands=1)])
    scenario.wait(0)
