"""Reset with read and write bursts outstanding, then accesses in the first cycle after it.

The host memory is reset with the block and drops what was outstanding. In
the first cycle after reset a register write and a register read start
together, the ring is set up during the reset sweep and its job's first
manager request goes out as soon as the block allows.
"""

from apy_model import programs
from apy_model.block import (CONTEXT, REG_IRQ_ENABLE, REG_STATUS, SQ_BASE_LO, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, NTT, PADD

SEED = 415
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
WORDS = 4 * N


def streaming_job(scenario, q):
    """Stores and loads that overlap, each 16 KiB, so reads and writes are both in flight."""
    program = [
        HLOAD(0, 0, 0),
        HSTORE(0, 1, 0),
        HLOAD(1, 2, 0),
        HSTORE(1, 1, WORDS),
        HLOAD(2, 2, WORDS),
        HSTORE(2, 1, 2 * WORDS),
        HLOAD(0, 2, 2 * WORDS),
        HSTORE(0, 1, 3 * WORDS),
        NTT(1),
        NTT(2),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    scenario.place_words(job.buffers[2], scenario.residues(3 * N, q))
    return job


def start_traffic(scenario, q):
    for ring, context in ((0, 141), (1, 142)):
        scenario.setup_ring(ring, context=context, size=2)
    scenario.submit(0, [streaming_job(scenario, q)], fate="reset", partial=True)
    scenario.idle(300)
    scenario.submit(1, [streaming_job(scenario, q)], fate="reset", partial=True)
    scenario.poll_core(0, 0x01, 0x01)
    scenario.poll_core(1, 0x01, 0x01)


def first_cycle_job(scenario, q):
    """Ring 0 set up from the first cycle after reset, with a register read beside its first write."""
    job = scenario.job(8, [HLOAD(0, 0, 0), KEYLOAD(0, 0, 1024), KLOAD(1, 0), NTT(0),
                           PADD(2, 0, 1), HSTORE(2, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(512, q))
    sq_base = scenario.allocate(64 << 2, align=4096)
    scenario.memory_profile(0)
    scenario.write_with_read(ring_register(0, SQ_BASE_LO), sq_base, REG_STATUS, 0x3)
    scenario.setup_ring(0, context=143, size=2, sq_base=sq_base)
    scenario.submit(0, [job])
    scenario.check_identity()


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)

    # Reset with the port frozen, reads and writes outstanding on both cores
    start_traffic(scenario, q)
    scenario.idle(1500)
    scenario.hold_port(total=4, reads=2, writes=2)
    scenario.reset(identity=False)
    first_cycle_job(scenario, q)
    scenario.wait_reset_sweep()
    scenario.wait(0)

    # Registers came back at their reset values
    scenario.read(ring_register(1, CONTEXT))
    scenario.read(ring_register(1, STATUS))
    scenario.read(REG_IRQ_ENABLE)
    scenario.disable_ring(0)

    # Reset again in full flow, with the interrupt enable written in the first cycle
    scenario.memory_profile(3)
    start_traffic(scenario, q)
    scenario.idle(2500)
    scenario.reset(identity=False)
    scenario.write_with_read(REG_IRQ_ENABLE, 0x3, ring_register(1, STATUS))
    scenario.read(REG_IRQ_ENABLE)
    scenario.check_identity()
    scenario.wait_reset_sweep()

    # Both cores run clean jobs
    scenario.setup_ring(0, context=144, size=2)
    scenario.setup_ring(1, context=145, size=2)
    scenario.submit(0, [programs.mixed_job(scenario, 8, q=q, key_in=0)])
    scenario.submit(1, [programs.transform_job(scenario, 10, q=q)])
    scenario.wait(0)
    scenario.wait(1)
