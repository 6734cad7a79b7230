"""Completion reservation of two rings whose host consumes late, beside five streaming rings.

The jobs in flight must hold their entries before any completion is written,
so a dispatcher with several descriptor reads in flight has to count them.
"""

from apy_model import programs
from apy_model.block import CQ_TAIL, REG_IRQ_STATUS, SQ_HEAD, STATUS, ring_register
from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PADD

SEED = 434
CORES = 8
LANES = 4

SMALL = 1
INFLIGHT = 3
OTHERS = (0, 2, 4, 5, 6)


def start_others(scenario, q, count):
    for ring in OTHERS:
        scenario.setup_ring(ring, context=190 + ring, size=4)
        scenario.submit(ring, programs.stream_jobs(scenario, count, q=q))


def pointers(scenario, ring):
    for offset in (SQ_HEAD, CQ_TAIL, STATUS):
        scenario.read(ring_register(ring, offset))


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.memory_profile(2)

    # Two entries: two jobs run, the repeated pair waits for the host
    scenario.setup_ring(SMALL, context=191, size=1)
    small = programs.stream_jobs(scenario, 2, log2n=8, q=q)
    start_others(scenario, q, 12)
    scenario.submit(SMALL, small)
    scenario.poll(ring_register(SMALL, SQ_HEAD), 2, 0xFFFF, 20000)
    scenario.submit(SMALL, small)
    scenario.wait(SMALL)
    scenario.idle(1500)
    pointers(scenario, SMALL)

    # Each consumed completion lets exactly one more descriptor through
    scenario.consume(SMALL, 1)
    scenario.wait(SMALL)
    scenario.idle(1500)
    pointers(scenario, SMALL)
    scenario.consume(SMALL, 3)
    scenario.wait(SMALL)
    pointers(scenario, SMALL)
    for ring in OTHERS:
        scenario.wait(ring)
        scenario.disable_ring(ring)

    # Four long jobs in flight hold all four entries before any completion
    scenario.memory_profile(4)
    scenario.setup_ring(INFLIGHT, context=193, size=2)
    program = [HLOAD(0, 0, 0), NTT(0), INTT(0), NTT(0), HSTORE(0, 1, 0)]
    long_jobs = programs.stream_jobs(scenario, 4, log2n=10, q=q, program=program)
    start_others(scenario, q, 10)
    scenario.submit(INFLIGHT, long_jobs)
    scenario.poll(ring_register(INFLIGHT, SQ_HEAD), 4, 0xFFFF, 20000)
    scenario.submit(INFLIGHT, long_jobs[:2])
    scenario.read(ring_register(INFLIGHT, SQ_HEAD))
    scenario.idle(1000)
    scenario.read(ring_register(INFLIGHT, SQ_HEAD))
    scenario.wait(INFLIGHT)
    scenario.idle(1500)
    pointers(scenario, INFLIGHT)

    # Two consumed entries take the two waiting descriptors
    scenario.memory_profile(2)
    scenario.consume(INFLIGHT, 2)
    scenario.wait(INFLIGHT)
    pointers(scenario, INFLIGHT)
    for ring in OTHERS:
        scenario.wait(ring)
        scenario.disable_ring(ring)

    # A completion write outstanding: its entry is not counted until the response
    scenario.memory_profile(2)
    scenario.write(REG_IRQ_STATUS, 0xFF)
    scenario.disable_ring(SMALL)
    scenario.setup_ring(SMALL, context=191, size=1)
    quiet = programs.stream_jobs(scenario, 2, q=q, program=[HLOAD(0, 0, 0), NTT(0),
                                                          PADD(1, 0, 0)])
    scenario.hold_port(total=1, writes=1, hold_writes=True, wait=False)
    scenario.submit(SMALL, quiet)
    scenario.wait_frozen()
    scenario.read(ring_register(SMALL, CQ_TAIL), expect=0)
    scenario.read(REG_IRQ_STATUS, expect=0)
    scenario.read(ring_register(SMALL, STATUS), mask=0x3, expect=0x1)
    scenario.release_port(200)
    scenario.wait(SMALL)
    scenario.read(REG_IRQ_STATUS)
