"""Reset while eight rings stream jobs through a slow host memory, then accesses at once.

Each job may end, be cut short or never be fetched before the reset, so all
of their writes are optional.
"""

from apy_model import programs
from apy_model.block import (CQ_TAIL, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATUS, RINGS,
                             SQ_BASE_LO, SQ_HEAD, STATUS, ring_register)

SEED = 436
CORES = 8
LANES = 4


def start_traffic(scenario, q):
    for ring in range(RINGS):
        scenario.setup_ring(ring, context=220 + ring, size=4)
    for ring in range(RINGS):
        scenario.submit(ring, programs.stream_jobs(scenario, 12, log2n=6 + ring % 3, q=q),
                        fate="reset", partial=True, maybe=True)


def after_reset(scenario, q, first_write, first_read):
    """Accesses from the first cycle after reset, rings rung during the sweep."""
    scenario.write_with_read(first_write[0], first_write[1], first_read)
    rings = (0, 5)
    for ring in rings:
        scenario.setup_ring(ring, context=230 + ring, size=2)
        scenario.submit(ring, programs.stream_jobs(scenario, 3, q=q))
    scenario.check_identity()
    scenario.read(REG_STATUS, 0x1, expect=0x1)
    scenario.wait_reset_sweep()
    for ring in rings:
        scenario.wait(ring)
    for ring in range(RINGS):
        if ring not in rings:
            for offset in (STATUS, SQ_HEAD, CQ_TAIL):
                scenario.read(ring_register(ring, offset))
    scenario.read(REG_IRQ_STATUS)
    for ring in rings:
        scenario.disable_ring(ring)


def build(scenario):
    q = scenario.prime(9, 20, 31)

    # Frozen with reads and writes outstanding
    scenario.memory_profile(2)
    start_traffic(scenario, q)
    scenario.idle(1200)
    scenario.hold_port(total=3, reads=1, writes=1)
    scenario.reset(identity=False)
    after_reset(scenario, q, (ring_register(0, SQ_BASE_LO), scenario.allocate(4096)),
                REG_STATUS)

    # In full flow, responses gathered in rounds
    scenario.memory_profile(4)
    start_traffic(scenario, q)
    scenario.idle(2500)
    scenario.reset(identity=False)
    scenario.memory_profile(2)
    after_reset(scenario, q, (REG_IRQ_ENABLE, 0xFF), ring_register(3, STATUS))

    # Once more with the default profile and a longer run before the reset
    scenario.memory_profile(3)
    start_traffic(scenario, q)
    scenario.idle(5000)
    scenario.reset(identity=False)
    after_reset(scenario, q, (REG_IRQ_STATUS, 0xFFFF), ring_register(7, CQ_TAIL))
