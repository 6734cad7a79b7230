"""Abort of one ring of long jobs while seven rings stream short jobs through a slow host memory.

Jobs queued shortly before the abort may be fetched or not, so each either
ends ABORTED or is dropped, and the ring must come to rest disabled and idle.
"""

from apy_model import programs
from apy_model.block import SQ_HEAD, ring_register
from apy_model.isa import HLOAD, INTT, NTT

SEED = 431
CORES = 8
LANES = 4

ABORTED = 0
OTHERS = range(1, 8)
ABORTED_TAG = 0x0AB00000
LOG2N = 12
N = 1 << LOG2N


def long_job(scenario, q):
    """About 20,000 cycles of loads and transforms, so no cut point shows.

    Every aborted job has the same tag, because they may finish in any order.
    """
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), INTT(0), NTT(0)], q=q, tag=ABORTED_TAG)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def start_others(scenario, q):
    for ring in OTHERS:
        scenario.setup_ring(ring, context=150 + ring, size=4)
        scenario.submit(ring, programs.stream_jobs(scenario, 12, q=q))


def finish_others(scenario):
    for ring in OTHERS:
        scenario.wait(ring)
        scenario.disable_ring(ring)


def abort_round(scenario, q, profile, fetched, queued, delay):
    """Abort ring 0 delay cycles after queueing more jobs behind those already fetched.

    The testbench's abort checks work per ring and cannot tell one aborted
    job's completion from another's, so they are armed only in rounds where
    the ring can hold one job.
    """
    scenario.memory_profile(profile)
    scenario.setup_ring(ABORTED, context=150, size=2)
    start_others(scenario, q)
    if fetched:
        scenario.submit(ABORTED, [long_job(scenario, q) for _ in range(fetched)], fate="abort")
        scenario.poll(ring_register(ABORTED, SQ_HEAD), fetched, 0xFFFF, 20000)
    else:
        scenario.idle(400)
    if queued:
        scenario.submit(ABORTED, [long_job(scenario, q) for _ in range(queued)], fate="abort",
                        maybe=True)
    scenario.idle(delay)
    checked = fetched + queued == 1
    if checked:
        scenario.watch(ABORTED)
    scenario.abort(ABORTED)
    if checked:
        scenario.idle(300)
        scenario.arm_watch(ABORTED)
    if queued:
        scenario.wait_idle(ABORTED)
    else:
        scenario.wait(ABORTED)
    finish_others(scenario)


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)

    # Every descriptor fetched before the abort
    abort_round(scenario, q, 2, fetched=1, queued=0, delay=0)
    abort_round(scenario, q, 4, fetched=2, queued=0, delay=0)

    # Two more queued shortly before the abort
    for profile, delay in ((4, 0), (2, 60), (4, 150), (2, 400), (4, 1000), (2, 2500)):
        abort_round(scenario, q, profile, fetched=2, queued=2, delay=delay)

    # Only queued ones, so the ring may have fetched none of them or all
    for profile, queued, delay in ((2, 1, 0), (2, 2, 40), (4, 1, 300), (2, 1, 800), (2, 2, 2000)):
        abort_round(scenario, q, profile, fetched=0, queued=queued, delay=delay)

    # The ring runs a clean job afterwards
    scenario.setup_ring(ABORTED, context=150, size=2)
    scenario.read(ring_register(ABORTED, SQ_HEAD))
    scenario.submit(ABORTED, [programs.mixed_job(scenario, 8)])
    scenario.wait(ABORTED)
