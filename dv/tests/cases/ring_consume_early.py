"""Host consumes completion entries as their phase bits turn new, before the records' write responses."""

from apy_model.block import (CQ_HEAD, CQ_TAIL, REG_IRQ_ENABLE, REG_IRQ_STATUS, SQ_HEAD,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, PADD

SEED = 141
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
RING = 3
SIZE = 1
ENTRIES = 1 << SIZE
JOBS = 12


def top_up(scenario, jobs, target):
    """Queue descriptors up to target; a reused entry holds the same descriptor."""
    first = scenario.submitted[RING]
    target = min(JOBS, target)
    if target > first:
        scenario.submit(RING, [jobs[index % ENTRIES] for index in range(first, target)])


def check_parked(scenario, count):
    """The entry is consumed but its response is parked, so CQ_TAIL and the interrupt wait."""
    scenario.read(ring_register(RING, CQ_HEAD), 0xFFFF)
    scenario.read(ring_register(RING, CQ_TAIL), 0xFFFF)
    scenario.read(REG_IRQ_STATUS, 1 << RING)


def answer(scenario, count):
    """Let the oldest parked response go and see CQ_TAIL pass its entry with the interrupt."""
    scenario.unpark_completion(RING)
    scenario.wait_irq(5000)
    scenario.poll(ring_register(RING, CQ_TAIL), count, 0xFFFF, 2000)
    scenario.write(REG_IRQ_STATUS, 1 << RING)
    scenario.read(REG_IRQ_STATUS, 1 << RING)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    jobs = []
    for _ in range(ENTRIES):
        job = scenario.job(LOG2N, [HLOAD(0, 0, 0), PADD(1, 0, 0), HSTORE(1, 1, 0)], q=q)
        scenario.place_words(job.buffers[0], scenario.residues(N, q))
        jobs.append(job)

    scenario.setup_ring(RING, context=23, size=SIZE)
    scenario.write(REG_IRQ_ENABLE, 1 << RING)
    scenario.park_completions(RING)

    # Both entries fetched and written, two more queued that the reservation holds back
    top_up(scenario, jobs, ENTRIES)
    scenario.poll(ring_register(RING, SQ_HEAD), ENTRIES, 0xFFFF, 20000)
    top_up(scenario, jobs, 2 * ENTRIES)
    scenario.wait_entry(RING, 0, 20000)
    scenario.wait_entry(RING, 1, 20000)
    scenario.idle(400)
    scenario.read(ring_register(RING, SQ_HEAD), 0xFFFF)
    check_parked(scenario, 0)

    # Entry 0 consumed ahead of CQ_TAIL lets exactly one more descriptor through,
    # though a fourth is queued
    scenario.consume(RING, 1)
    check_parked(scenario, 0)
    scenario.idle(400)
    answer(scenario, 1)
    answer(scenario, 2)
    scenario.poll(ring_register(RING, SQ_HEAD), 3, 0xFFFF, 20000)
    scenario.idle(400)
    scenario.read(ring_register(RING, SQ_HEAD), 0xFFFF)

    # From here each entry is consumed as it turns new, then its response arrives
    scenario.consume(RING, 2)
    for count in range(2, JOBS):
        top_up(scenario, jobs, count + ENTRIES)
        scenario.wait_entry(RING, count, 20000)
        scenario.consume(RING, count + 1)
        check_parked(scenario, count)
        answer(scenario, count + 1)

    scenario.park_completions(RING, on=False)
    scenario.wait(RING)
    scenario.disable_ring(RING)
