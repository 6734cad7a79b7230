"""BCONV at its largest sizes: 32 source limbs to 64 targets, a 304-row table, N = 64 and 128."""

SEED = 508


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(96, 25, 31)
    scenario.submit(0, [scenario.bconv(64, moduli[:32], moduli[32:]),
                        scenario.bconv(128, moduli[64:], moduli[:64])])
    scenario.wait(0)
