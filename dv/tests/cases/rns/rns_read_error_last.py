"""An error on the last read of a BCONV job, then five jobs of its shape queued behind it or rung after it.

Each round answers the failing read a different fixed number of cycles
after its AR, so that its error meets the job's end in every order.
"""

SEED = 541
N = 64
LATENCIES = (1, 2, 3, 4, 6, 9)


def bconv(scenario, moduli, sources=1):
    return scenario.bconv(N, moduli[:sources], moduli[sources:sources + 2])


def failing(scenario, moduli, response, sources, latency):
    """The source tile of the last limb, the job's last read, gets the error."""
    job = bconv(scenario, moduli, sources)
    tile = job.groups[0].tile(0, sources - 1, 0)
    scenario.error_range(tile, tile + 255, response)
    scenario.delay_range(tile, tile + 255, latency)
    return job


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=6)
    moduli = scenario.moduli(4)

    # SLVERR and DECERR in turn on the only read or the second of two, the
    # later jobs queued behind the failing one
    for round, latency in enumerate(LATENCIES):
        response = 2 + round % 2
        sources = 1 + round // 3
        scenario.submit(0, [failing(scenario, moduli, response, sources, latency)]
                        + [bconv(scenario, moduli) for _ in range(5)])
        scenario.wait(0)
        scenario.clear_delays()

    # The later jobs rung once the failing one has completed
    for response, sources in ((2, 1), (3, 2)):
        scenario.submit(0, [failing(scenario, moduli, response, sources, 2)])
        scenario.wait(0)
        scenario.clear_delays()
        scenario.submit(0, [bconv(scenario, moduli) for _ in range(5)])
        scenario.wait(0)
