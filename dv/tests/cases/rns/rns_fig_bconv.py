"""Figure workload: BCONV lane utilization, N = 4,096, S = 4, T = 8, MACS = 16."""

SEED = 530
MACS = 16


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(12)
    scenario.submit(0, [scenario.bconv(4096, moduli[:4], moduli[4:])])
    scenario.wait(0)
