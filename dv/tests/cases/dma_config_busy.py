"""Ring configuration refused while the ring runs a job or aborts, release refused meanwhile.

The host memory holds the job's read bursts, so the job is certain to be
running, or the abort certain to be draining, while the writes arrive.
"""

from apy_model.block import (CONFIG_REGISTERS, CONTEXT, CONTROL, CQ_BASE_HI, CQ_BASE_LO,
                             REG_ERROR, REG_RELEASE, RING_ABORTING, RING_CONFIG_ERROR,
                             RING_ENABLED, SIZE, SQ_BASE_HI, SQ_BASE_LO, STATUS, ring_register)
from apy_model.isa import HLOAD, HSTORE, NTT

SEED = 416
CORES = 1
LANES = 2

LOG2N = 12
N = 1 << LOG2N
WORDS = 4 * N
RING = 3
OTHER = 4
NEW_VALUES = {SQ_BASE_LO: 0x7000, SQ_BASE_HI: 0x5, CQ_BASE_LO: 0x9000, CQ_BASE_HI: 0x6,
              SIZE: 5, CONTEXT: 99}


def loads(scenario, q, store):
    program = [HLOAD(0, 0, 0), HLOAD(1, 0, WORDS), HLOAD(2, 0, 2 * WORDS), NTT(0)]
    if store:
        program.append(HSTORE(0, 1, 0))
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def try_configuration(scenario, ring, status):
    """Every configuration register refuses a new value; STATUS shows CONFIG_ERROR."""
    for offset in CONFIG_REGISTERS:
        scenario.commands.append(f"W {ring_register(ring, offset):03x} {NEW_VALUES[offset]:08x}")
        scenario.block.rings[ring].config_error = True
        scenario.read(ring_register(ring, offset))
        scenario.read(ring_register(ring, STATUS), expect=status | RING_CONFIG_ERROR)
        scenario.write(ring_register(ring, STATUS), RING_CONFIG_ERROR)
        scenario.read(ring_register(ring, STATUS), expect=status)


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.setup_ring(RING, context=81, size=2)

    # Enabled with a job running: refused, and the job completes into the old queue
    scenario.submit(RING, [loads(scenario, q, store=True)])
    scenario.hold(RING)
    scenario.poll_core(0, 0x1 | RING << 1, 0x0F)
    scenario.hold_port(total=2, reads=2)
    try_configuration(scenario, RING, RING_ENABLED)
    scenario.release(81)
    scenario.read(REG_ERROR, expect=1)
    scenario.write(REG_ERROR, 1)
    scenario.release_port(100)
    scenario.wait(RING)

    # Another ring is configured meanwhile as usual
    scenario.setup_ring(OTHER, context=82, size=1)
    scenario.disable_ring(OTHER)

    # Aborting with reads held: refused again, ENABLE and release ignored
    scenario.submit(RING, [loads(scenario, q, store=False)], fate="abort")
    scenario.poll_core(0, 0x1 | RING << 1, 0x0F)
    scenario.hold_port(total=2, reads=2)
    scenario.abort(RING)
    busy = RING_ENABLED | RING_ABORTING
    scenario.read(ring_register(RING, STATUS), expect=busy)
    try_configuration(scenario, RING, busy)
    scenario.commands.append(f"W {ring_register(RING, CONTROL):03x} 00000001")
    scenario.read(ring_register(RING, STATUS), expect=busy)
    scenario.release(81)
    scenario.read(REG_ERROR, expect=1)
    scenario.write(REG_ERROR, 1)
    scenario.read(REG_RELEASE)
    scenario.release_port(100)
    scenario.wait(RING)

    # Idle and disabled, the writes take effect
    for offset in (SIZE, CONTEXT):
        scenario.write(ring_register(RING, offset), NEW_VALUES[offset])
        scenario.read(ring_register(RING, offset))
    scenario.read(ring_register(RING, STATUS))
