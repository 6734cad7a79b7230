"""LINCOMB with one operand at N = 128, the unused v' words and polynomial stride random."""

SEED = 504


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(3)
    source = scenario.region(128, 1, 3, poly_stride=0x1234_5670)
    scenario.submit(0, [scenario.lincomb(128, moduli, operands=1, source=source)])
    scenario.wait(0)
