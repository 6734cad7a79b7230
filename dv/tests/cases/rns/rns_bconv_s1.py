"""BCONV from one source limb, bound by its writes: S = 1 to T = 16 and T = 1."""

SEED = 509


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(17)
    scenario.submit(0, [scenario.bconv(1024, moduli[:1], moduli[1:]),
                        scenario.bconv(256, moduli[1:2], moduli[:1])])
    scenario.wait(0)
