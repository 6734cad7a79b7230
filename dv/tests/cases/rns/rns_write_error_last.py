"""An error on the last write burst of a BCONV job, then five jobs of its shape queued behind it or rung after it.

Each round answers the failing burst a different fixed number of cycles
after its last beat, so that its error meets the job's end in every order.
"""

SEED = 540
N = 64
LATENCIES = (1, 2, 3, 4, 6, 9)


def bconv(scenario, moduli):
    return scenario.bconv(N, moduli[:1], moduli[1:3])


def failing(scenario, moduli, response, latency):
    """Its second output tile, the job's last write burst, gets the error."""
    job = bconv(scenario, moduli)
    tile = job.groups[2].tile(0, 1, 0)
    scenario.error_range(tile, tile + 255, response)
    scenario.delay_range(tile, tile + 255, latency)
    return job


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=6)
    moduli = scenario.moduli(3)

    # SLVERR and DECERR in turn, the later jobs queued behind the failing one
    for round, latency in enumerate(LATENCIES):
        response = 2 + round % 2
        scenario.submit(0, [failing(scenario, moduli, response, latency)]
                        + [bconv(scenario, moduli) for _ in range(5)])
        scenario.wait(0)
        scenario.clear_delays()

    # The later jobs rung once the failing one has completed
    for response, latency in ((2, 1), (3, 4)):
        scenario.submit(0, [failing(scenario, moduli, response, latency)])
        scenario.wait(0)
        scenario.clear_delays()
        scenario.submit(0, [bconv(scenario, moduli) for _ in range(5)])
        scenario.wait(0)
