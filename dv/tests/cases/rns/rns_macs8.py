"""One job of each operation on the MACS = 8 build."""

SEED = 505
MACS = 8


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(10)
    jobs = [scenario.bconv(128, moduli[:3], moduli[3:]),
            scenario.ksip(128, moduli[:4], 2),
            scenario.lincomb(128, moduli[:5], operands=2)]
    scenario.submit(0, jobs)
    scenario.wait(0)
