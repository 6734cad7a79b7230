"""KSIP with D = 2 and D = 4, two tiles, behind a job that still holds key landing space, so that its key reads wait."""

SEED = 542
N = 128


def build(scenario):
    scenario.memory_profile(2)
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(1)
    for digits in (2, 4):
        # Sixteen digits fill the key FIFO twice over for one tile
        scenario.submit(0, [scenario.ksip(64, moduli, 16), scenario.ksip(N, moduli, digits)])
        scenario.wait(0)
