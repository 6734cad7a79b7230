"""Invalid descriptors of a ring aborted on every cycle from 0 to 40 after the doorbell: counted ones complete DESC_ERROR."""

from apy_model import msk_programs

SEED = 750
LANES = 2
RING = 2
SIZE = 2


def invalid_job(scenario):
    # Layer count 5 with log2 N = 6
    return msk_programs.transform_job(scenario, 6, q=7681, layers=5)


def build(scenario):
    scenario.memory_profile(0)
    for latency in (8, 11, 14):
        for delay in range(41):
            scenario.setup_ring(RING, size=SIZE)
            base = scenario.queue_base[RING]
            scenario.clear_delays()
            scenario.delay_range(base, base + (64 << SIZE) - 1, latency)
            scenario.submit(RING, [invalid_job(scenario), invalid_job(scenario)], maybe=True)
            scenario.idle(delay)
            scenario.abort(RING)
            scenario.wait_idle(RING)

    scenario.clear_delays()
    scenario.setup_ring(RING, size=SIZE)
    scenario.submit(RING, [invalid_job(scenario), msk_programs.every_operation_job(scenario, 7)])
    scenario.wait(RING)
