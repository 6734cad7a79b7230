"""An error on the last write burst of a BCONV job, then five jobs of its shape queued behind it or rung after it."""

SEED = 540
N = 64


def bconv(scenario, moduli):
    return scenario.bconv(N, moduli[:1], moduli[1:3])


def failing(scenario, moduli, response):
    """Its second output tile, the job's last write burst, gets the error."""
    job = bconv(scenario, moduli)
    tile = job.groups[2].tile(0, 1, 0)
    scenario.error_range(tile, tile + 255, response)
    return job


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    moduli = scenario.moduli(3)

    # SLVERR, the later jobs queued behind it
    scenario.submit(0, [failing(scenario, moduli, 2)] + [bconv(scenario, moduli) for _ in range(5)])
    scenario.wait(0)

    # DECERR, the later jobs rung once it has completed
    scenario.submit(0, [failing(scenario, moduli, 3)])
    scenario.wait(0)
    scenario.submit(0, [bconv(scenario, moduli) for _ in range(5)])
    scenario.wait(0)
