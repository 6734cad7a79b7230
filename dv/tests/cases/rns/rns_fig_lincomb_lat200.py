"""Figure workload: LINCOMB read-channel occupancy at a read latency of 200 cycles, N = 4,096, E = 8, two operands."""

SEED = 532
READ_LATENCY = (200, 200)


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=2)
    scenario.submit(0, [scenario.lincomb(4096, scenario.moduli(8), operands=2)])
    scenario.wait(0)
