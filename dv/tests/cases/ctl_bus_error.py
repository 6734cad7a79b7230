"""Descriptor read and completion write errors while other rings' commands are outstanding."""

from apy_model import programs
from apy_model.block import (CQ_TAIL, REG_IRQ_ENABLE, REG_IRQ_STATUS, RINGS, SQ_HEAD, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, INTT, NTT

SEED = 435
CORES = 8
LANES = 4

DESC_LATE = 2
DESC_FIRST = 3
COMPLETION = 5
OTHERS = (0, 1, 6, 7)


def pointers(scenario, ring):
    for offset in (SQ_HEAD, CQ_TAIL, STATUS):
        scenario.read(ring_register(ring, offset))


def error_round(scenario, q, profile):
    scenario.memory_profile(profile)
    for ring in OTHERS:
        scenario.setup_ring(ring, context=200 + ring, size=4)
    for ring in (DESC_LATE, DESC_FIRST):
        scenario.setup_ring(ring, context=200 + ring, size=3)
    scenario.setup_ring(COMPLETION, context=200 + COMPLETION, size=1)

    # Second beat of descriptor 3 of one ring, first beat of descriptor 0 of another
    late = scenario.queue_base[DESC_LATE] + 3 * 64
    scenario.error_range(late + 32, late + 63, 3)
    first = scenario.queue_base[DESC_FIRST]
    scenario.error_range(first, first + 31, 2)
    cq_base = scenario.block.rings[COMPLETION].cq_base
    scenario.error_range(cq_base + 32, cq_base + 63, 2)

    for ring in OTHERS:
        scenario.submit(ring, programs.stream_jobs(scenario, 10, q=q))
    # Long jobs ahead of the failing descriptor, short ones behind it that never run
    program = [HLOAD(0, 0, 0), NTT(0), INTT(0), NTT(0), HSTORE(0, 1, 0)]
    scenario.submit(DESC_LATE, programs.stream_jobs(scenario, 3, log2n=10, q=q, program=program)
                    + programs.stream_jobs(scenario, 3, q=q))
    scenario.submit(DESC_FIRST, programs.stream_jobs(scenario, 2, q=q))
    # The reservation holds the third descriptor until the host consumes, and
    # by then the failed completion has stopped the ring
    pair = programs.stream_jobs(scenario, 2, log2n=8, q=q)
    scenario.submit(COMPLETION, pair + pair[:1])

    for ring in (COMPLETION, DESC_LATE, DESC_FIRST):
        scenario.wait(ring)
    scenario.consume(COMPLETION, 2)
    for ring in OTHERS:
        scenario.wait(ring)
    scenario.idle(2000)
    for ring in (DESC_LATE, DESC_FIRST, COMPLETION):
        pointers(scenario, ring)
    scenario.read(REG_IRQ_STATUS)
    scenario.wait_irq(100)
    scenario.write(REG_IRQ_STATUS, 0xFFFF)
    scenario.read(REG_IRQ_STATUS)
    for ring in OTHERS + (DESC_LATE, DESC_FIRST, COMPLETION):
        scenario.disable_ring(ring)


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.write(REG_IRQ_ENABLE, 0xFF << RINGS)
    error_round(scenario, q, 2)
    error_round(scenario, q, 4)

    # The rings run again on fresh queues
    for ring in (DESC_LATE, DESC_FIRST, COMPLETION):
        scenario.setup_ring(ring, context=210 + ring, size=2)
        scenario.submit(ring, programs.stream_jobs(scenario, 3, q=q))
    for ring in (DESC_LATE, DESC_FIRST, COMPLETION):
        scenario.wait(ring)
    scenario.read(REG_IRQ_STATUS)
