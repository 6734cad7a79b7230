"""A context released right after its last key write completes, rebound and read back as zeros."""

from apy_model.block import CONTEXT, CONTROL, REG_ERROR, ring_register
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 609
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

SPARE = 70


def release_after(scenario, ring, context, last):
    """The job's last instruction writes key lines, and the release follows its completion."""
    program = [HLOAD(0, 0, 0), KEYLOAD(0, 0, WORDS), last]
    job = scenario.job(LOG2N, program, q=scenario.q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, scenario.q))
    scenario.setup_ring(ring, context=context, size=2)
    scenario.submit(ring, [job])
    scenario.wait(ring, check_status=False)

    # Fewest register accesses between the completion and the release
    scenario.write(ring_register(ring, CONTROL), 0)
    scenario.write(ring_register(ring, CONTEXT), SPARE + ring)
    scenario.release(context)

    # Bound again at once: its job waits for the sweep and reads free lines
    scenario.setup_ring(1 - ring, context=context, size=2)
    check = scenario.job(LOG2N, [KLOAD(0, 0), HSTORE(0, 1, 0), KEYSTORE(LINES // 2, 1, WORDS)],
                         q=scenario.q)
    scenario.submit(1 - ring, [check])
    scenario.wait(1 - ring)
    scenario.disable_ring(1 - ring)
    scenario.wait_release()
    scenario.read(REG_ERROR, expect=0)


def build(scenario):
    scenario.q = scenario.prime(LOG2N + 1)
    release_after(scenario, 0, 61, KEYLOAD(LINES // 2, 0, 0))
    release_after(scenario, 1, 62, KSTORE(0, LINES // 2))
    release_after(scenario, 0, 63, KEYLOAD(0, 0, 0))
