"""Figure workload: KSIP read-channel occupancy, N = 4,096, D = 3, E = 8."""

SEED = 531


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=2)
    scenario.submit(0, [scenario.ksip(4096, scenario.moduli(8), 3)])
    scenario.wait(0)
