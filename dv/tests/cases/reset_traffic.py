"""Reset while jobs run on both cores with reads outstanding, then fresh jobs on a clean block."""

from apy_model import programs
from apy_model.block import (CONTEXT, REG_CORE_STATE, REG_STATUS, SQ_TAIL, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, NTT, PADD

SEED = 275
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
LINES = N // 16


def loader(scenario, ring, q):
    """Loads and transforms at N = 4,096 that write nothing to host memory."""
    program = [HLOAD(0, 0, 0), KEYLOAD(ring * LINES, 0, 8 * N), HLOAD(1, 0, 4 * N),
               NTT(0), NTT(1)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.setup_ring(0, context=141, size=2)
    scenario.setup_ring(1, context=142, size=2)
    for ring in (0, 1):
        scenario.submit(ring, [loader(scenario, ring, q), loader(scenario, ring, q)],
                        fate="reset")

    # Both cores hold a current and a pending job, loads in flight
    scenario.poll_core(0, 0x11, 0x11)
    scenario.poll_core(1, 0x11, 0x11)
    scenario.idle(300)
    scenario.reset()
    scenario.read(REG_STATUS, 0x1, expect=0x1)
    for core in (0, 1):
        scenario.read(REG_CORE_STATE + 4 * core)
    for ring in (0, 1):
        for offset in (CONTEXT, STATUS, SQ_TAIL):
            scenario.read(ring_register(ring, offset))
    scenario.wait_reset_sweep()

    # The keys loaded before the reset are gone
    scenario.setup_ring(0, context=141, size=2)
    program = [KLOAD(0, 0), HLOAD(1, 0, 0), NTT(1), PADD(2, 1, 0), HSTORE(2, 1, 0),
               HSTORE(0, 1, 1024)]
    fresh = scenario.job(8, program, q=q)
    scenario.place_words(fresh.buffers[0], scenario.residues(256, q))
    scenario.submit(0, [fresh])
    scenario.wait(0)

    # Both cores run again
    scenario.setup_ring(1, context=142, size=2)
    scenario.submit(0, [programs.mixed_job(scenario, 8, key_in=0)])
    scenario.submit(1, [programs.mixed_job(scenario, 8, key_in=1024)])
    scenario.wait(0)
    scenario.wait(1)
