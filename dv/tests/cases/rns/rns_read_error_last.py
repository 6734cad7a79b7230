"""An error on the last read of a BCONV job, then five jobs of its shape queued behind it or rung after it."""

SEED = 541
N = 64


def bconv(scenario, moduli, sources=1):
    return scenario.bconv(N, moduli[:sources], moduli[sources:sources + 2])


def failing(scenario, moduli, response, sources):
    """The source tile of the last limb, the job's last read, gets the error."""
    job = bconv(scenario, moduli, sources)
    tile = job.groups[0].tile(0, sources - 1, 0)
    scenario.error_range(tile, tile + 255, response)
    return job


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=4)
    moduli = scenario.moduli(4)

    # SLVERR on the only read, the later jobs queued behind it
    scenario.submit(0, [failing(scenario, moduli, 2, 1)] + [bconv(scenario, moduli) for _ in range(5)])
    scenario.wait(0)

    # DECERR on the second of two reads, the later jobs rung once it has completed
    scenario.submit(0, [failing(scenario, moduli, 3, 2)])
    scenario.wait(0)
    scenario.submit(0, [bconv(scenario, moduli) for _ in range(5)])
    scenario.wait(0)
