"""A ring disabled while its descriptors are being fetched, beside six streaming rings.

Whether a descriptor read in flight when ENABLE clears is dropped is left
open, so the jobs queued just before the disable either run to their end
with their completions or leave no trace.
"""

from apy_model import programs
from apy_model.block import CONTROL, CQ_TAIL, SQ_HEAD, STATUS, ring_register

SEED = 432
CORES = 8
LANES = 4

DISABLED = 0
OTHERS = range(2, 8)


def start_others(scenario, q):
    for ring in OTHERS:
        scenario.setup_ring(ring, context=160 + ring, size=4)
        scenario.submit(ring, programs.stream_jobs(scenario, 12, q=q))


def finish_others(scenario):
    for ring in OTHERS:
        scenario.wait(ring)
        scenario.disable_ring(ring)


def disable_round(scenario, q, fetched, queued, log2n, delay):
    scenario.setup_ring(DISABLED, context=160, size=4)
    start_others(scenario, q)
    jobs = programs.stream_jobs(scenario, fetched + queued, log2n=log2n, q=q)
    if fetched:
        scenario.submit(DISABLED, jobs[:fetched])
        scenario.poll(ring_register(DISABLED, SQ_HEAD), fetched, 0xFFFF, 20000)
    scenario.submit(DISABLED, jobs[fetched:], maybe=True)
    scenario.idle(delay)
    scenario.comment("disable ring 0 shortly after its doorbell")
    scenario.write(ring_register(DISABLED, CONTROL), 0)
    scenario.wait_idle(DISABLED)
    finish_others(scenario)


def build(scenario):
    q = scenario.prime(9, 20, 31)

    rounds = ((2, 4, 6, 6, 0), (4, 3, 8, 8, 0), (2, 0, 5, 6, 0), (2, 4, 6, 6, 500),
              (4, 3, 8, 8, 1200), (2, 0, 5, 6, 2500), (4, 0, 10, 6, 800))
    for profile, fetched, queued, log2n, delay in rounds:
        scenario.memory_profile(profile)
        disable_round(scenario, q, fetched, queued, log2n, delay)

    # A fresh configuration is taken and the pointers start from zero
    scenario.setup_ring(DISABLED, context=161, size=3)
    for offset in (SQ_HEAD, CQ_TAIL, STATUS):
        scenario.read(ring_register(DISABLED, offset))
    scenario.submit(DISABLED, programs.stream_jobs(scenario, 4, q=q))
    scenario.wait(DISABLED)
