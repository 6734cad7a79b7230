"""Design-review case R3: BCONV at S = 4 under read latencies of 10 to 60 cycles, outputs checked."""

SEED = 517
READ_LATENCY = (10, 60)
S = 4
T = 8
N = 2048


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(S + T)
    scenario.submit(0, [scenario.bconv(N, moduli[:S], moduli[S:]),
                        scenario.bconv(N, moduli[:S], moduli[S:])])
    scenario.wait(0)
