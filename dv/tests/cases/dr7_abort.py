"""Design-review case 7, second-review case 4: an abort spares the other ring's pending job."""

from apy_model import programs
from apy_model.block import CONTROL, STATUS, ring_register
from apy_model.isa import HLOAD, INTT, NTT

SEED = 274
CORES = 1
LANES = 2

ABORTED = 0
OTHER = 1
CURRENT_RING_MASK = 0x0F
PENDING_RING_MASK = 0xF0


def current(ring):
    return 0x1 | ring << 1


def pending(ring):
    return 0x10 | ring << 5


def long_job(scenario, q):
    """Seven transforms at N = 1,024 that write nothing, so any cut point looks the same."""
    program = [HLOAD(0, 0, 0)] + [NTT(0), INTT(0)] * 3 + [NTT(0)]
    job = scenario.job(10, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(1024, q))
    return job


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.setup_ring(ABORTED, context=131, size=2)
    scenario.setup_ring(OTHER, context=132, size=2)

    # Ring 0's job runs on core 0 and ring 1's job waits as pending with its seeds queued
    scenario.submit(ABORTED, [long_job(scenario, q)], fate="abort")
    scenario.poll_core(0, current(ABORTED), CURRENT_RING_MASK)
    scenario.submit(OTHER, [programs.mixed_job(scenario, 8)])
    scenario.poll_core(0, pending(OTHER), PENDING_RING_MASK)
    scenario.abort(ABORTED)
    scenario.wait(ABORTED)
    scenario.wait(OTHER)

    # ABORT to a disabled ring changes nothing
    scenario.write(ring_register(ABORTED, CONTROL), 0x2)
    scenario.read(ring_register(ABORTED, STATUS))
    scenario.read(ring_register(ABORTED, CONTROL))

    # After promotion: ring 0's job was pending behind ring 1's and is now current
    scenario.setup_ring(ABORTED, context=131, size=2)
    scenario.submit(OTHER, [programs.transform_job(scenario, 10, q=q)])
    scenario.poll_core(0, current(OTHER), CURRENT_RING_MASK)
    scenario.submit(ABORTED, [long_job(scenario, q)], fate="abort")
    scenario.poll_core(0, pending(ABORTED), PENDING_RING_MASK)
    scenario.poll_core(0, current(ABORTED), CURRENT_RING_MASK)
    scenario.submit(OTHER, [programs.mixed_job(scenario, 8)])
    scenario.poll_core(0, pending(OTHER), PENDING_RING_MASK)
    scenario.abort(ABORTED, control=0x3)
    scenario.wait(ABORTED)
    scenario.wait(OTHER)
